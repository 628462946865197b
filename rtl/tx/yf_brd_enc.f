yf_brd_enc_lane.sv
yf_brd_enc.sv
