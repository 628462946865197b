yf_ham_sd_pkg.sv
yf_ham_sd_rank.sv
yf_ham_sd_word.sv
yf_ham_sd.sv
