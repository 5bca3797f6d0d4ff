M234.eqy