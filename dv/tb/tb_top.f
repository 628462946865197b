-F ../../rtl/yf_top.f
yf_tb_pkg.sv
yf_apb_master.sv
yf_axis_source.sv
yf_line_monitor.sv
tb_top.sv
