// Access assertions for the two-port RAM wrapper.
module bgn_ram_1r1w_chk #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6
) (
    input wire              clk,
    input wire              ram_wr_en,
    input wire [ADDR_W-1:0] ram_wr_addr,
    input wire              ram_rd_en,
    input wire [ADDR_W-1:0] ram_rd_addr
);

  initial begin
    assert (DEPTH <= (1 << ADDR_W) && WIDTH > 0)
    else $fatal(1, "bgn_ram_1r1w: DEPTH does not fit ADDR_W");
  end

  // ONE READ AND ONE WRITE A CYCLE
  a_en_known :
  assert property (@(posedge clk) !$isunknown({ram_wr_en, ram_rd_en}));

  a_wr_addr_range :
  assert property (@(posedge clk) ram_wr_en |-> !$isunknown(ram_wr_addr) && ram_wr_addr < DEPTH);

  a_rd_addr_range :
  assert property (@(posedge clk) ram_rd_en |-> !$isunknown(ram_rd_addr) && ram_rd_addr < DEPTH);

endmodule

bind bgn_ram_1r1w bgn_ram_1r1w_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_bgn_ram_1r1w_chk (
    .clk        (clk),
    .ram_wr_en  (ram_wr_en),
    .ram_wr_addr(ram_wr_addr),
    .ram_rd_en  (ram_rd_en),
    .ram_rd_addr(ram_rd_addr)
);
