yf_rxfrm_words.sv
