yf_ram_pkg.sv
yf_fifo.sv
yf_ram_1p_macro.sv
yf_ram_1r1w_macro.sv
yf_ram_1r1w.sv
yf_ram_1p.sv
yf_clk_gate.sv
-F macros/yf_macros.f
