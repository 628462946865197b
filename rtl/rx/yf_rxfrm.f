yf_rxfrm_corr_slice.sv
yf_rxfrm_corr.sv
yf_rxfrm_find.sv
yf_rxfrm_lock.sv
yf_rxfrm_shift.sv
yf_rxfrm_pilot.sv
yf_rxfrm_words.sv
yf_rxfrm.sv
