yf_stc_enc_parity.sv
yf_stc_enc.sv
