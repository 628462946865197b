-F pkg/yf_pkg.f
-F common/yf_common.f
-F regs/yf_regs.f
-F tx/yf_ingress.f
-F tx/yf_brd_enc.f
-F tx/yf_txfrm.f
top/yf_top.sv
