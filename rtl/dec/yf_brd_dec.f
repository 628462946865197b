yf_brd_win_pkg.sv
yf_brd_win_ring.sv
yf_brd_win_bank.sv
yf_brd_win_ctrl.sv
yf_brd_win_arrival.sv
yf_brd_win_requests.sv
yf_brd_win_convert.sv
yf_brd_win_soft.sv
yf_brd_win_hard.sv
yf_brd_win_final.sv
yf_brd_win_lane.sv
yf_brd_win.sv
yf_brd_dec.sv
