yf_txfrm_pilot.sv
yf_txfrm_lane.sv
yf_txfrm_inject.sv
yf_txfrm.sv
