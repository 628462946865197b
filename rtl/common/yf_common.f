yf_fifo.sv
yf_ram_1r1w.sv
yf_ram_1p.sv
yf_clk_gate.sv
