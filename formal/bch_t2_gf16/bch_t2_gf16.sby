# eBCH(16,7) word decoder: every error of weight up to two is corrected and
# every error of weight three is flagged, for every codeword.
# Bounded proof of depth 10: one reset cycle, the decoder latency of six
# cycles and three more cycles. The inputs are constant, so the first output
# at cycle 7 already covers every codeword and error.

[options]
mode bmc
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -D FORMAL --top bch_t2_gf16 yf_gf_pkg.sv yf_gf_mul.sv yf_bch_hd_t2.sv yf_bch_hd_word.sv bch_t2_gf16.sv
prep -top bch_t2_gf16

[files]
../../rtl/dec/yf_gf_pkg.sv
../../rtl/dec/yf_gf_mul.sv
../../rtl/dec/yf_bch_hd_t2.sv
../../rtl/dec/yf_bch_hd_word.sv
bch_t2_gf16.sv
