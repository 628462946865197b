-F yf_top.f
top/yf_gang_pair.sv
