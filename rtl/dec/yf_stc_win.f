-F yf_bch_hd_stc.f
yf_stc_win_pkg.sv
yf_stc_win_arrival.sv
yf_stc_win_timing.sv
yf_stc_win_banks.sv
yf_stc_win_decode.sv
yf_stc_win_final.sv
yf_stc_win.sv
