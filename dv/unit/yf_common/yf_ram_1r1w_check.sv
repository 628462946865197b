// =============================================================================
// yf_ram_1r1w_check.sv : random traffic and checks for one yf_ram_1r1w
// =============================================================================

module yf_ram_1r1w_check
  import yf_ram_pkg::*;
#(
    parameter string       NAME  = "1r1w",
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 48,
    parameter ram_shape_e  SHAPE = RAM_AUTO
) (
    input  logic        i_clk,
    input  logic        i_running,
    output int unsigned o_errors,
    output int unsigned o_checks,
    output int unsigned o_low_checks,
    output int unsigned o_high_checks,
    output int unsigned o_collisions,
    output int unsigned o_idle_holds
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned CHUNKS = (WIDTH + 31) / 32;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic              read = 1'b0;
  logic [ADDR_W-1:0] read_addr = '0;
  logic [ WIDTH-1:0] read_data;
  logic              write = 1'b0;
  logic [ADDR_W-1:0] write_addr = '0;
  logic [ WIDTH-1:0] write_data = '0;

  yf_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .SHAPE(SHAPE)
  ) u_ram (
      .i_clk       (i_clk),
      .i_read      (read),
      .i_read_addr (read_addr),
      .o_read_data (read_data),
      .i_write     (write),
      .i_write_addr(write_addr),
      .i_write_data(write_data)
  );

  // ===========================================================================
  // Reference
  // ===========================================================================
  // A read of the word written in the same cycle expects the old word.
  logic [WIDTH-1:0] model                [DEPTH];
  bit               known                [DEPTH];
  logic [WIDTH-1:0] expect_data;
  bit               expect_known = 1'b0;
  bit               expect_high = 1'b0;
  bit               was_collision = 1'b0;
  bit               was_idle = 1'b0;

  initial begin
    o_errors = 0;
    o_checks = 0;
    o_low_checks = 0;
    o_high_checks = 0;
    o_collisions = 0;
    o_idle_holds = 0;
    foreach (known[i]) known[i] = 1'b0;
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [CHUNKS*32-1:0] wide;
    for (int i = 0; i < CHUNKS; i++) wide[32*i+:32] = $urandom;
    return WIDTH'(wide);
  endfunction

  // Stimulus and check at the falling edge
  always @(negedge i_clk) begin
    if (i_running) begin
      if (expect_known) begin
        if (read_data !== expect_data) begin
          $error("%s: read %h, expected %h", NAME, read_data, expect_data);
          o_errors++;
        end
        o_checks++;
        if (expect_high) o_high_checks++;
        else o_low_checks++;
        if (was_collision) o_collisions++;
        if (was_idle) o_idle_holds++;
      end

      read <= ($urandom_range(3) != 0);
      write <= ($urandom_range(3) != 0);
      read_addr <= ADDR_W'($urandom_range(DEPTH - 1));
      write_addr <= ADDR_W'($urandom_range(DEPTH - 1));
      write_data <= random_word();
      if ($urandom_range(3) == 0) read_addr <= write_addr;
    end
  end

  always @(posedge i_clk) begin
    if (i_running) begin
      was_idle <= !read;
      if (read) begin
        expect_data  <= model[read_addr];
        expect_known <= known[read_addr];
        expect_high  <= (read_addr >= ADDR_W'(DEPTH / 2));
      end
      was_collision <= read && write && (read_addr == write_addr) && known[read_addr];
      if (write) begin
        model[write_addr] <= write_data;
        known[write_addr] <= 1'b1;
      end
    end
  end

endmodule
