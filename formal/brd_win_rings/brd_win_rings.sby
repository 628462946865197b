# Braided window control at its real size (soft ring 66 rows, hard ring 42,
# final ring 16, frame row ring 288). The properties are the assertions of
# yf_brd_win_ctrl and yf_brd_win_ring, with reset, flush, beats, gaps and
# frame starts free under the input rules.
#
# timing: slots are at least four beats long, the slot starts in flight are
#   bounded, soft and hard writes land in the fourth and second slot after
#   their read, and no writer overtakes the oldest read of its ring.
#   Unbounded proof by property-directed reachability.
# read1 to read5, soft1 to soft3, hard4, hard5: every agent of that stage and
#   time base keeps its fixed distance in rows from the reference agent of
#   its ring, and its history flag is set exactly while its row is below 0,
#   across resets and flushes.
# soft_base, hard_base, egress_base: the soft, hard and egress time bases
#   follow the read base by the slot starts in flight, in slot counts and in
#   ring positions, and the egress history flags are exact.
# The ring tasks are unbounded proofs by induction of depth 2, with the
# history leads of the harness as extra invariants. One task per stage keeps
# each induction small. Every task removes the assertions of the others.

[tasks]
timing
read1
read2
read3
read4
read5
soft1
soft2
soft3
hard4
hard5
soft_base
hard_base
egress_base

[options]
mode prove
read1: depth 2
read2: depth 2
read3: depth 2
read4: depth 2
read5: depth 2
soft1: depth 2
soft2: depth 2
soft3: depth 2
hard4: depth 2
hard5: depth 2
soft_base: depth 2
hard_base: depth 2
egress_base: depth 2

[engines]
timing: abc pdr
read1: smtbmc yices
read2: smtbmc yices
read3: smtbmc yices
read4: smtbmc yices
read5: smtbmc yices
soft1: smtbmc yices
soft2: smtbmc yices
soft3: smtbmc yices
hard4: smtbmc yices
hard5: smtbmc yices
soft_base: smtbmc yices
hard_base: smtbmc yices
egress_base: smtbmc yices

[script]
read_slang -U SYNTHESIS -D FORMAL --top brd_win_rings yf_pkg.sv yf_brd_win_pkg.sv yf_brd_win_ring.sv yf_brd_win_ctrl.sv brd_win_rings.sv
prep -top brd_win_rings
timing: select -set keep brd_win_rings/u_dut.a_first_at_row_start brd_win_rings/u_dut.a_flush_alone brd_win_rings/u_dut.a_slot_length brd_win_rings/u_dut.a_slot_starts brd_win_rings/u_dut.a_soft_round_trip brd_win_rings/u_dut.a_hard_round_trip brd_win_rings/u_dut.a_soft_ring brd_win_rings/u_dut.a_hard_ring brd_win_rings/u_dut.a_final_ring
read1: select -set keep brd_win_rings/u_dut.g_read?1?.* brd_win_rings/u_dut.g_read_check?1?.* brd_win_rings/g_read?1?.* brd_win_rings/u_dut.g_read?1?.u_back.* brd_win_rings/g_read?1?.a_back_lead brd_win_rings/u_dut.g_read?5?.u_back.* brd_win_rings/g_read?5?.a_back_lead
read2: select -set keep brd_win_rings/u_dut.g_read?2?.* brd_win_rings/u_dut.g_read_check?2?.* brd_win_rings/g_read?2?.* brd_win_rings/u_dut.g_read?1?.u_back.* brd_win_rings/g_read?1?.a_back_lead brd_win_rings/u_dut.g_read?5?.u_back.* brd_win_rings/g_read?5?.a_back_lead
read3: select -set keep brd_win_rings/u_dut.g_read?3?.* brd_win_rings/u_dut.g_read_check?3?.* brd_win_rings/g_read?3?.* brd_win_rings/u_dut.g_read?1?.u_back.* brd_win_rings/g_read?1?.a_back_lead brd_win_rings/u_dut.g_read?5?.u_back.* brd_win_rings/g_read?5?.a_back_lead
read4: select -set keep brd_win_rings/u_dut.g_read?4?.* brd_win_rings/u_dut.g_read_check?4?.* brd_win_rings/g_read?4?.* brd_win_rings/u_dut.g_read?1?.u_back.* brd_win_rings/g_read?1?.a_back_lead brd_win_rings/u_dut.g_read?5?.u_back.* brd_win_rings/g_read?5?.a_back_lead
read5: select -set keep brd_win_rings/u_dut.g_read?5?.* brd_win_rings/u_dut.g_read_check?5?.* brd_win_rings/g_read?5?.* brd_win_rings/u_dut.g_read?1?.u_back.* brd_win_rings/g_read?1?.a_back_lead brd_win_rings/u_dut.g_read?5?.u_back.* brd_win_rings/g_read?5?.a_back_lead
soft1: select -set keep brd_win_rings/u_dut.g_soft?1?.* brd_win_rings/u_dut.g_soft_check?1?.* brd_win_rings/g_soft?1?.* brd_win_rings/u_dut.g_soft?1?.u_back.* brd_win_rings/g_soft?1?.a_back_lead
soft2: select -set keep brd_win_rings/u_dut.g_soft?2?.* brd_win_rings/u_dut.g_soft_check?2?.* brd_win_rings/g_soft?2?.* brd_win_rings/u_dut.g_soft?1?.u_back.* brd_win_rings/g_soft?1?.a_back_lead
soft3: select -set keep brd_win_rings/u_dut.g_soft?3?.* brd_win_rings/u_dut.g_soft_check?3?.* brd_win_rings/g_soft?3?.* brd_win_rings/u_dut.g_soft?1?.u_back.* brd_win_rings/g_soft?1?.a_back_lead
hard4: select -set keep brd_win_rings/u_dut.g_hard?0?.* brd_win_rings/u_dut.g_hard_check?0?.* brd_win_rings/g_hard?0?.* brd_win_rings/u_dut.g_hard?0?.u_back.* brd_win_rings/g_hard?0?.a_back_lead brd_win_rings/u_dut.g_hard?1?.g_column?0?.g_final.u_front.* brd_win_rings/g_hard?1?.g_column?0?.g_final.a_front_lead
hard5: select -set keep brd_win_rings/u_dut.g_hard?1?.* brd_win_rings/u_dut.g_hard_check?1?.* brd_win_rings/g_hard?1?.* brd_win_rings/u_dut.g_hard?0?.u_back.* brd_win_rings/g_hard?0?.a_back_lead brd_win_rings/u_dut.g_hard?1?.g_column?0?.g_final.u_front.* brd_win_rings/g_hard?1?.g_column?0?.g_final.a_front_lead
soft_base: select -set keep brd_win_rings/u_dut.a_soft_base brd_win_rings/u_dut.a_soft_follows_read brd_win_rings/u_dut.a_flush_clears brd_win_rings/u_dut.g_read?1?.u_back.* brd_win_rings/g_read?1?.a_back_lead brd_win_rings/u_dut.g_soft?1?.u_back.* brd_win_rings/g_soft?1?.a_back_lead
hard_base: select -set keep brd_win_rings/u_dut.a_hard_base brd_win_rings/u_dut.a_hard_follows_read brd_win_rings/u_dut.g_read?5?.u_back.* brd_win_rings/g_read?5?.a_back_lead brd_win_rings/u_dut.g_hard?0?.u_back.* brd_win_rings/g_hard?0?.a_back_lead
egress_base: select -set keep brd_win_rings/u_dut.a_egress_base brd_win_rings/u_dut.a_egress_follows_final brd_win_rings/u_dut.a_egress_history brd_win_rings/a_egress_lead brd_win_rings/u_dut.u_egress.* brd_win_rings/u_dut.u_early.* brd_win_rings/u_dut.g_hard?1?.g_column?0?.g_final.u_front.* brd_win_rings/g_hard?1?.g_column?0?.g_final.a_front_lead brd_win_rings/u_dut.g_read?1?.u_back.* brd_win_rings/g_read?1?.a_back_lead
chformal -assert -remove brd_win_rings/t:$check @keep %d

[files]
../../rtl/pkg/yf_pkg.sv
../../rtl/dec/yf_brd_win_pkg.sv
../../rtl/dec/yf_brd_win_ring.sv
../../rtl/dec/yf_brd_win_ctrl.sv
brd_win_rings.sv
