-F ../pkg/yf_pkg.f
yf_top_ports.sv
../top/yf_gang_pair.sv
