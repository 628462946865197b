yf_regs_count.sv
