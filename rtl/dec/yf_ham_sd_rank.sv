// =============================================================================
// yf_ham_sd_rank.sv : four least reliable of sorted position lists
// =============================================================================

module yf_ham_sd_rank
  import yf_ham_sd_pkg::*;
#(
    parameter int unsigned LISTS = 4,
    parameter int unsigned DEPTH = HAM_LRPS
) (
    input  ham_lrp_t [   LISTS-1:0][DEPTH-1:0]                  i_lists,
    output ham_lrp_t [HAM_LRPS-1:0]                             o_smallest,
    output logic     [HAM_LRPS-1:0][   LISTS-1:0][DEPTH-1:0] o_select
);

  localparam int unsigned ENTRIES = LISTS * DEPTH;
  localparam int unsigned RANK_W = $clog2(ENTRIES + 1);

  // ===========================================================================
  // Rank of every entry
  // ===========================================================================
  // Every list holds lower positions than the lists above it and is sorted,
  // so an equal reliability goes to the lower list, and within a list an
  // entry has exactly its index ahead of it.
  logic [LISTS-1:0][DEPTH-1:0][LISTS-1:0][DEPTH-1:0] ahead;
  logic [LISTS-1:0][DEPTH-1:0][RANK_W-1:0] rank;

  always_comb begin
    for (int g = 0; g < LISTS; g++) begin
      for (int i = 0; i < DEPTH; i++) begin
        for (int h = 0; h < LISTS; h++) begin
          for (int j = 0; j < DEPTH; j++) begin
            if (h < g) begin
              ahead[g][i][h][j] = i_lists[h][j].rel <= i_lists[g][i].rel;
            end else if (h > g) begin
              ahead[g][i][h][j] = i_lists[h][j].rel < i_lists[g][i].rel;
            end else begin
              ahead[g][i][h][j] = 1'b0;
            end
          end
        end
      end
    end

    for (int g = 0; g < LISTS; g++) begin
      for (int i = 0; i < DEPTH; i++) begin
        rank[g][i] = RANK_W'(i);
        for (int h = 0; h < LISTS; h++) begin
          for (int j = 0; j < DEPTH; j++) begin
            rank[g][i] += RANK_W'(ahead[g][i][h][j]);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Select by rank
  // ===========================================================================
  // The one-hot select lets the user pick data of its own that goes with an
  // entry, without decoding the chosen position again.
  always_comb begin
    o_smallest = '0;
    o_select   = '0;
    for (int k = 0; k < HAM_LRPS; k++) begin
      for (int g = 0; g < LISTS; g++) begin
        for (int i = 0; i <= k && i < DEPTH; i++) begin
          o_select[k][g][i] = rank[g][i] == RANK_W'(k);
          if (o_select[k][g][i]) begin
            o_smallest[k] |= i_lists[g][i];
          end
        end
      end
    end
  end

endmodule
