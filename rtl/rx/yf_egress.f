yf_egress_gearbox.sv
yf_egress_stc.sv
yf_egress_descrambler.sv
yf_egress_fifo.sv
yf_egress.sv
