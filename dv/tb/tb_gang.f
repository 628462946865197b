-F ../../rtl/yf_gang_pair.f
yf_gang_check.sv
yf_gang_check_bind.sv
yf_tb_pkg.sv
yf_apb_master.sv
yf_axis_source.sv
yf_line_monitor.sv
yf_line_rx_driver.sv
yf_axis_sink.sv
tb_gang.sv
