yf_bch_hd_t2.sv
yf_bch_hd_word.sv
