yf_brd_enc.sv
