// =============================================================================
// yf_gang_check_bind.sv : pair checks bound into yf_gang_pair
// =============================================================================

bind yf_gang_pair yf_gang_check u_gang_check (
    .i_clk            (i_clk),
    .i_rst_n          ({u_secondary.u_gang.u_rx.i_rst_n, u_primary.u_gang.u_rx.i_rst_n}),
    .i_line_beat      ({u_secondary.u_gang.u_rx.i_line_beat, u_primary.u_gang.u_rx.i_line_beat}),
    .i_line_llr       ({u_secondary.u_gang.u_rx.i_line_llr, u_primary.u_gang.u_rx.i_line_llr}),
    .i_primary_beat   ({u_secondary.u_gang.u_rx.i_primary_beat, u_primary.u_gang.u_rx.i_primary_beat}),
    .i_primary_first  ({u_secondary.u_gang.u_rx.i_primary_first, u_primary.u_gang.u_rx.i_primary_first}),
    .i_primary_count  ({u_secondary.u_gang.u_rx.i_primary_count, u_primary.u_gang.u_rx.i_primary_count}),
    .i_secondary_beat ({u_secondary.u_gang.u_rx.i_secondary_beat, u_primary.u_gang.u_rx.i_secondary_beat}),
    .i_secondary_first({u_secondary.u_gang.u_rx.i_secondary_first, u_primary.u_gang.u_rx.i_secondary_first}),
    .i_secondary_count({u_secondary.u_gang.u_rx.i_secondary_count, u_primary.u_gang.u_rx.i_secondary_count}),
    .i_own_is_primary ({u_secondary.u_gang.u_rx.i_own_is_primary, u_primary.u_gang.u_rx.i_own_is_primary}),
    .i_dec_beat       ({u_secondary.u_gang.u_rx.o_dec_beat, u_primary.u_gang.u_rx.o_dec_beat}),
    .i_dec_first      ({u_secondary.u_gang.u_rx.o_dec_first, u_primary.u_gang.u_rx.o_dec_first}),
    .i_dec_llr        ({u_secondary.u_gang.u_rx.o_dec_llr, u_primary.u_gang.u_rx.o_dec_llr}),
    .i_dec_flush      ({u_secondary.u_gang.u_rx.o_dec_flush, u_primary.u_gang.u_rx.o_dec_flush})
);
