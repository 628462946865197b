yf_txfrm.sv
