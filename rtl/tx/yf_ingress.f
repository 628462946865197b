yf_ingress.sv
