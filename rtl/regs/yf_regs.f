yf_regs_count.sv
yf_regs_alarm.sv
yf_regs_irq.sv
yf_regs.sv
