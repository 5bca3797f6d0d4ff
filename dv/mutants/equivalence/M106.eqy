M94.eqy