yf_bch_hd_t3.sv
yf_bch_hd_stc.sv
