yf_regs_alarm.sv
