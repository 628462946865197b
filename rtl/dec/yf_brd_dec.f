yf_brd_win_pkg.sv
yf_brd_win_ring.sv
yf_brd_win_agent.sv
yf_brd_win_rings.sv
yf_brd_win_timing.sv
yf_brd_win_egress_row.sv
yf_brd_win_bank.sv
yf_brd_win_arrival.sv
yf_brd_win_soft.sv
yf_brd_win_hard.sv
yf_brd_win_stage4.sv
yf_brd_win_final.sv
yf_brd_win_banks.sv
yf_brd_win_lane.sv
yf_brd_win.sv
yf_brd_dec.sv
