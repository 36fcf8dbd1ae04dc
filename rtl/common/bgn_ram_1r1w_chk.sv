// Access assertions for the two-port RAM wrapper.
module bgn_ram_1r1w_chk #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6,
    parameter bit     COLLISION_BUFFER = 1'b1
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

  // Enables come from flops that are random until the reset reaches them, so
  // the range checks start after the first cycle with no request
  reg armed;
  initial armed = 1'b0;
  always @(posedge clk) if (!ram_wr_en && !ram_rd_en) armed <= 1'b1;

  // ONE READ AND ONE WRITE A CYCLE
  a_en_known :
  assert property (@(posedge clk) !$isunknown({ram_wr_en, ram_rd_en}));

  a_wr_addr_known :
  assert property (@(posedge clk) armed && ram_wr_en |-> !$isunknown(ram_wr_addr));

  a_wr_addr_range :
  assert property (@(posedge clk) armed && ram_wr_en |-> 32'(ram_wr_addr) < DEPTH);

  a_rd_addr_known :
  assert property (@(posedge clk) armed && ram_rd_en |-> !$isunknown(ram_rd_addr));

  a_rd_addr_range :
  assert property (@(posedge clk) armed && ram_rd_en |-> 32'(ram_rd_addr) < DEPTH);

  // SAME-WORD ACCESS
  // Without the collision buffer a macro would return undefined data, so the
  // users of such a RAM must keep a read and a write of one word apart
  a_no_collision :
  assert property (@(posedge clk) armed && !COLLISION_BUFFER && ram_wr_en && ram_rd_en
      |-> ram_wr_addr != ram_rd_addr);

endmodule

bind bgn_ram_1r1w bgn_ram_1r1w_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W),
    .COLLISION_BUFFER(COLLISION_BUFFER)
) u_bgn_ram_1r1w_chk (
    .clk        (clk),
    .ram_wr_en  (ram_wr_en),
    .ram_wr_addr(ram_wr_addr),
    .ram_rd_en  (ram_rd_en),
    .ram_rd_addr(ram_rd_addr)
);
