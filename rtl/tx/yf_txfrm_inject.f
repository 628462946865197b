yf_txfrm_inject.sv
