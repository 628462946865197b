yf_stc_win_pkg.sv
yf_stc_win_arrival.sv
yf_stc_win_timing.sv
yf_stc_win_banks.sv
yf_stc_win_decode.sv
yf_stc_win_final.sv
yf_stc_win.sv
