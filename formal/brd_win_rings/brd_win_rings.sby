# Braided window slot timing and ring positions at their real size (L 62
# rows, BE 18 per stage, FE 38, D 42, G 57, H 2C-4, frame row 288). Reset,
# flush, beats, gaps and frame starts are free under the input rules.
#
# timing: the slot phase is one-hot, a slot has at least four beats, and the
#   decodes of one stage are at least four beats apart. Unbounded proof by
#   property-directed reachability.
# rings: every ring counter stays in its ring, its history lead only counts
#   down and its history rows sit at their ring positions, and every agent
#   keeps the distance of its row offset from the reference agent of its
#   ring, across resets and flushes. The properties are the assertions of
#   yf_brd_win_ring and yf_brd_win_rings. Unbounded proof by induction of
#   depth 2.
# Each task removes the assertions of the other.

[tasks]
timing
rings

[options]
mode prove
rings: depth 2

[engines]
timing: abc pdr
rings: smtbmc yices

[script]
read_slang -U SYNTHESIS -D FORMAL --top brd_win_rings yf_pkg.sv yf_brd_win_pkg.sv yf_brd_win_ring.sv yf_brd_win_agent.sv yf_brd_win_rings.sv yf_brd_win_timing.sv brd_win_rings.sv
prep -top brd_win_rings
timing: select -set keep brd_win_rings/u_timing.*
rings: select -set keep brd_win_rings/u_rings.* brd_win_rings/u_rings.*.* brd_win_rings/u_rings.*.*.* brd_win_rings/u_rings.*.*.*.*
chformal -assert -remove brd_win_rings/t:$check @keep %d

[files]
../../rtl/pkg/yf_pkg.sv
../../rtl/dec/yf_brd_win_pkg.sv
../../rtl/dec/yf_brd_win_ring.sv
../../rtl/dec/yf_brd_win_agent.sv
../../rtl/dec/yf_brd_win_rings.sv
../../rtl/dec/yf_brd_win_timing.sv
brd_win_rings.sv
