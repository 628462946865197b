# Two gang receive units joined as the shell joins them. The slots of each
# cross a sender and a receiver register to the other, and both take the same
# pair view, two cycles after the beats that each writes into its own buffer.
# Reset is in the first cycle. Line beats, frame starts, counters, lock, line
# flushes and the pair run are free under the rules of the framer: a line
# locks with a frame start, loses its lock only with a flush, starts a frame
# with its first beat after a flush, and then every 1190 beats. Both lines
# are quiet in the reset cycle and the next, because the buffer takes its
# first write only in the cycle after reset, and the framer needs far longer
# to lock. The frame length, the lead limit of 32 beats and the buffer of 64
# beats are those of the design. yf_gang_rx is read with SYNTHESIS, which
# leaves out its own assertions, because they are implications that the
# proof front end does not take.
#
# The properties hold for both units:
#   a_lockstep: both units raise o_dec_beat, o_dec_first and o_dec_flush in
#     the same cycles.
#   a_first_beat, a_next_beat: each decoder beat carries, in its kept units,
#     the next beat of its own line from the frame start of the pair, and in
#     its exchanged units the beat of the partner line with the same index.
#     A stream starts on the last frame starts of both lines, whose counters
#     are equal.
#   a_buffer_overflow: a_buffer_overflow of yf_gang_rx, so a locked pair never
#     overwrites a beat that it has not read.
#   a_lead_flush: a lead beyond 32 beats of a locked pair flushes it within
#     three cycles of the pair view that shows it.
# Unbounded proofs by k-induction, of depth 5 for control and 4 for data,
# strengthened by the invariants of gang_rx_invariants.svh, which are proved
# with them. control proves the pair state, the positions, the lead and the
# buffer fill. data takes those as assumptions and proves the buffer
# contents, the reads, the exchange and the decoder beats. reach covers a
# pair lock (step 6), a flush of the locked pair for another cause (step 7)
# and later decoder beats (step 11). reach_lead covers a lead of +32 and -32
# while locked (step 38) and a flush by the lead (step 40), and checks from
# step 34, because fewer steps cannot deliver 33 beats.
#
# The data is cut to the bits that carry tags. Each beat has a tag (marker,
# line and an 8-bit sequence number) in LLRs 0 and 1 of units 0 and 1 of lane
# 0, and every other LLR is 0. The tags sit in bits 0 to 9 of macro column 0
# and bits 16 to 25 of column 1. The proof model of the macro
# (gang_rx_macro.sv) stores bits 0 to 25 of each word and reads the rest as 0.
# The script deletes the words and read registers of columns 2 to 77 and ties
# their read data to 0, and the bits of the wide data registers that no
# property reads fall away. Every LLR of a lane takes the same path through
# the slots, the link and the merge, chosen by its unit and the beat parity
# alone, and units 0 and 1 take the kept and the exchanged path in turn, so
# the tags stand for the other units. The address and enable registers of the
# cut columns are not covered here, and a_column_copies checks them in
# simulation.

[tasks]
control
data
reach
reach_lead

[options]
control: mode prove
control: depth 5
data: mode prove
data: depth 4
reach: mode cover
reach: depth 12
reach_lead: mode cover
reach_lead: depth 44
reach_lead: skip 34

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top gang_rx yf_pkg.sv yf_ram_pkg.sv gang_rx_macro.sv yf_ram_1r1w_macro.sv yf_ram_1r1w.sv yf_gang_rx.sv gang_rx.sv
tee -q proc
select -set columns w:*.u_macro.read_r w:*.u_macro.word_r %u %ci1 t:$dff %i
select -set tagged w:*.u_rx.g_column?0?.u_ram.*.u_macro.* w:*.u_rx.g_column?1?.u_ram.*.u_macro.* %u %ci1 t:$dff %i
delete @columns @tagged %d
tee -q prep -top gang_rx
setundef -zero -undriven
tee -q splitcells
tee -q opt_dff
tee -q opt_clean
select -set control */a_lockstep */a_lead_flush */g_check*.a_buffer_overflow */i_same_state */i_unread_idle */i_locked_positions */i_unread_low */i_spread */i_lead_near */i_lead_pipe */i_due */g_line*
select -set data */g_check*.a_first_beat */g_check*.a_next_beat */g_buffer*
control: chformal -assert -remove @data
data: chformal -assert -assert2assume @control
reach: chformal -cover -remove */c_lead_*
reach_lead: chformal -cover -remove */c_pair_lock */c_decoder_beats */c_line_flush

[files]
../../rtl/pkg/yf_pkg.sv
../../rtl/common/yf_ram_pkg.sv
../../rtl/common/yf_ram_1r1w_macro.sv
../../rtl/common/yf_ram_1r1w.sv
../../rtl/top/yf_gang_rx.sv
gang_rx_macro.sv
gang_rx_invariants.svh
gang_rx.sv
