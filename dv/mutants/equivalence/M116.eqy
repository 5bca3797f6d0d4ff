M113.eqy