-F ../common/yf_common.f
-F yf_ham_sd.f
-F yf_stc_win.f
yf_stc_dec.sv
