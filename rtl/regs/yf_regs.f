yf_regs.sv
