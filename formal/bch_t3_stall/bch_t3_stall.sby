# Shortened (14,2) t=3 locator solver over GF(2^4) with stalls: a word may
# enter in any cycle and the enable may be low in any cycle. The harness
# gives the solver the syndromes and parities of each word. A watched word,
# which may be any word, must leave after four enabled cycles with the
# locators of its own error, or flagged when the error has weight four, and
# the other words are free.
# Bounded proof of depth 10: one reset cycle, the latency of four enabled
# cycles and five cycles more, so the first word may meet up to five stalls.

[options]
mode bmc
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -D FORMAL --top bch_t3_stall yf_gf_pkg.sv yf_gf_mul.sv yf_bch_hd_t3.sv bch_t3_stall.sv
prep -top bch_t3_stall

[files]
../../rtl/dec/yf_gf_pkg.sv
../../rtl/dec/yf_gf_mul.sv
../../rtl/dec/yf_bch_hd_t3.sv
bch_t3_stall.sv
