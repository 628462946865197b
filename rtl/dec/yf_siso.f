yf_siso_pkg.sv
yf_siso_rank.sv
yf_siso_lrp.sv
yf_siso_metric.sv
yf_siso_compete.sv
yf_siso.sv
