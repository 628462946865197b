-F pkg/yf_pkg.f
-F dec/yf_stc_dec.f
-F regs/yf_regs.f
-F tx/yf_ingress.f
-F tx/yf_brd_enc.f
-F tx/yf_stc_enc.f
-F tx/yf_txfrm.f
-F rx/yf_rxfrm.f
dec/yf_bch_hd_t2.sv
dec/yf_bch_hd_word.sv
-F dec/yf_siso.f
-F dec/yf_brd_dec.f
-F rx/yf_egress.f
top/yf_top.sv
