-F pkg/yf_pkg.f
-F common/yf_common.f
-F dec/yf_gf.f
-F dec/yf_bch_hd.f
-F dec/yf_bch_hd_stc.f
-F dec/yf_siso.f
-F dec/yf_ham_sd.f
-F dec/yf_stc_win.f
-F dec/yf_brd_dec.f
-F dec/yf_stc_dec.f
-F regs/yf_regs.f
-F tx/yf_ingress.f
-F tx/yf_brd_enc.f
-F tx/yf_stc_enc.f
-F tx/yf_txfrm.f
-F rx/yf_rxfrm.f
-F rx/yf_egress.f
top/yf_idle_gate.sv
-F top/yf_gang.f
top/yf_top.sv
