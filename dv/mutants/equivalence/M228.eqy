M227.eqy