yf_gf_pkg.sv
yf_gf_mul.sv
