rtl/pwr/bgn_pwr.v
