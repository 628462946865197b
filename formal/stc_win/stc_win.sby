# Staircase window pointers at their real size: the timing module with the
# tile row completions of the frame positions (rows 8, 9 or 12 beats apart,
# tile rows 31 of consecutive blocks 283 to 286 beats apart). Reset, flush
# and relock are free. Every other cycle is a beat, because the timing state
# changes only in beats and a property that holds in a beat holds in the
# gap before it.
#
# The properties are the pointer assertions of yf_stc_win_timing: decodes
# touch only blocks the arrival has completed and written, egress reads a
# block only after its last decode and the last decode of the next pair,
# the arrival reuses a D position or a G buffer only after egress left it,
# waiting tile rows reach D and G before their ring half is reused, the pair
# windows end inside their period, egress of a block ends before the next
# starts, and the accesses found one beat ahead for the macro registers are
# those of their beat. The harness states the period, window, arrival and egress state
# as functions of the frame beat, with the egress read beats of the
# schedule checker (stc_win_egress.svh), and proves these too. Unbounded
# proof by induction of depth 24.

[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS -D FORMAL --top stc_win yf_pkg.sv yf_stc_win_pkg.sv yf_stc_win_timing.sv stc_win.sv
prep -top stc_win

[files]
../../rtl/pkg/yf_pkg.sv
../../rtl/dec/yf_stc_win_pkg.sv
../../rtl/dec/yf_stc_win_timing.sv
stc_win.sv
stc_win_egress.svh
