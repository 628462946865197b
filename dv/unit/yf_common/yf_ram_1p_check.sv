// =============================================================================
// yf_ram_1p_check.sv : random traffic and checks for one yf_ram_1p
// =============================================================================

module yf_ram_1p_check
  import yf_ram_pkg::*;
#(
    parameter string       NAME  = "1p",
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 20,
    parameter ram_shape_e  SHAPE = RAM_AUTO
) (
    input  logic        i_clk,
    input  logic        i_running,
    output int unsigned o_errors,
    output int unsigned o_checks,
    output int unsigned o_low_checks,
    output int unsigned o_high_checks,
    output int unsigned o_after_write,
    output int unsigned o_write_then_read
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned CHUNKS = (WIDTH + 31) / 32;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic              enable = 1'b0;
  logic              write = 1'b0;
  logic [ADDR_W-1:0] addr = '0;
  logic [ WIDTH-1:0] write_data = '0;
  logic [ WIDTH-1:0] read_data;

  yf_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .SHAPE(SHAPE)
  ) u_ram (
      .i_clk       (i_clk),
      .i_enable    (enable),
      .i_write     (write),
      .i_addr      (addr),
      .i_write_data(write_data),
      .o_read_data (read_data)
  );

  // ===========================================================================
  // Reference
  // ===========================================================================
  // Words never written are not checked.
  logic [ WIDTH-1:0] model                   [DEPTH];
  bit                known                   [DEPTH];
  logic [ WIDTH-1:0] expect_data;
  bit                expect_known = 1'b0;
  bit                expect_high = 1'b0;
  bit                was_write = 1'b0;
  bit                was_written_read = 1'b0;
  logic [ADDR_W-1:0] last_write_addr = '0;
  bit                last_was_write = 1'b0;

  initial begin
    o_errors = 0;
    o_checks = 0;
    o_low_checks = 0;
    o_high_checks = 0;
    o_after_write = 0;
    o_write_then_read = 0;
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
        if (was_write) o_after_write++;
        if (was_written_read) o_write_then_read++;
      end

      enable <= ($urandom_range(4) != 0);
      write <= ($urandom_range(1) != 0);
      addr <= ADDR_W'($urandom_range(DEPTH - 1));
      write_data <= random_word();

      // read back the word written in the cycle before
      if (last_was_write && $urandom_range(3) == 0) begin
        enable <= 1'b1;
        write  <= 1'b0;
        addr   <= last_write_addr;
      end
    end
  end

  always @(posedge i_clk) begin
    if (i_running) begin
      was_write <= enable && write;
      last_was_write <= enable && write;
      if (enable && write) last_write_addr <= addr;
      if (enable && !write) begin
        expect_data <= model[addr];
        expect_known <= known[addr];
        expect_high <= (addr >= ADDR_W'(DEPTH / 2));
        was_written_read <= last_was_write && (addr == last_write_addr) && known[addr];
      end
      if (enable && write) begin
        model[addr] <= write_data;
        known[addr] <= 1'b1;
      end
    end
  end

endmodule
