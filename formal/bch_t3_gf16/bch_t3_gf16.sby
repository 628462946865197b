# Shortened (14,2) t=3 word decoder over GF(2^4): every error of weight up
# to three is corrected and every error of weight four is flagged, for every
# codeword. GF(2^4) has cube roots of unity like GF(2^10), so the locator
# path for A = 0 is taken, and alpha^14 is the one locator outside the word,
# as alpha^1022 is for the staircase component.
# Bounded proof of 11 clock cycles: one reset cycle, the decoder latency of
# six cycles and four more. The clock gates of the word registers hold a
# latch, so every clock phase is a solver step and the depth is 22. The
# inputs are constant, so the first output at cycle 7 already covers every
# codeword and error.

[options]
mode bmc
depth 22
multiclock on

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -D FORMAL --top bch_t3_gf16 yf_clk_gate.sv yf_gf_pkg.sv yf_gf_mul.sv yf_bch_hd_t3.sv yf_bch_hd_stc.sv bch_t3_gf16.sv
read_verilog -formal -sv bch_t3_gf16_clock.sv
prep -top bch_t3_gf16_clock

[files]
../../rtl/common/yf_clk_gate.sv
../../rtl/dec/yf_gf_pkg.sv
../../rtl/dec/yf_gf_mul.sv
../../rtl/dec/yf_bch_hd_t3.sv
../../rtl/dec/yf_bch_hd_stc.sv
bch_t3_gf16.sv
bch_t3_gf16_clock.sv
