yf_pkg.sv
