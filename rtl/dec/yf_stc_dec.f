yf_stc_dec.sv
