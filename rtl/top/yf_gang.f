yf_gang_regs.sv
yf_gang_rx.sv
yf_gang.sv
