M115.eqy