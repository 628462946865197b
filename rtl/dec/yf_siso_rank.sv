// =============================================================================
// yf_siso_rank.sv : four smallest of sorted position lists
// =============================================================================

module yf_siso_rank
  import yf_siso_pkg::*;
#(
    parameter int unsigned LISTS = 4,
    parameter int unsigned DEPTH = LRPS
) (
    input  lrp_t [LISTS-1:0][DEPTH-1:0] i_lists,
    output lrp_t [ LRPS-1:0]            o_smallest
);

  localparam int unsigned RANK_W = $clog2(LISTS * DEPTH + 1);

  // Every position of list g lies below every position of list g + 1, so an
  // equal reliability is settled by the list order and the key needs no index.
  // The rank is a plain sum of comparison bits, which synthesis builds as a
  // compressor tree rather than a chain of conditional increments.
  logic [LISTS-1:0][DEPTH-1:0][LISTS-1:0][DEPTH-1:0] ahead;
  logic [LISTS-1:0][DEPTH-1:0][RANK_W-1:0] rank;

  always_comb begin
    for (int g = 0; g < LISTS; g++) begin
      for (int i = 0; i < DEPTH; i++) begin
        for (int h = 0; h < LISTS; h++) begin
          for (int j = 0; j < DEPTH; j++) begin
            if (h < g) begin
              ahead[g][i][h][j] = i_lists[h][j].rho <= i_lists[g][i].rho;
            end else if (h > g) begin
              ahead[g][i][h][j] = i_lists[h][j].rho < i_lists[g][i].rho;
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
  always_comb begin
    o_smallest = '0;
    for (int k = 0; k < LRPS; k++) begin
      for (int g = 0; g < LISTS; g++) begin
        for (int i = 0; i <= k && i < DEPTH; i++) begin
          if (rank[g][i] == RANK_W'(k)) begin
            o_smallest[k] |= i_lists[g][i];
          end
        end
      end
    end
  end

endmodule
