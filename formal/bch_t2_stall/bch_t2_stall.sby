# eBCH(8,1) word decoder over GF(2^3) with stalls: a word may enter in any
# cycle and the enable may be low in any cycle. A watched word, which may be
# any word, must leave after six enabled cycles with the correction or the
# flag of its own codeword and error, and the other words are free. The
# pipeline control does not depend on M, and GF(2^3) keeps the solver time
# short, while bch_t2_gf16 covers the field arithmetic on GF(2^4).
# Bounded proof of depth 16: one reset cycle, the latency of six enabled
# cycles and nine cycles more, so the first word may meet up to nine stalls.

[options]
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -D FORMAL --top bch_t2_stall yf_gf_pkg.sv yf_gf_mul.sv yf_bch_hd_t2.sv yf_bch_hd_word.sv bch_t2_stall.sv
prep -top bch_t2_stall

[files]
../../rtl/dec/yf_gf_pkg.sv
../../rtl/dec/yf_gf_mul.sv
../../rtl/dec/yf_bch_hd_t2.sv
../../rtl/dec/yf_bch_hd_word.sv
bch_t2_stall.sv
