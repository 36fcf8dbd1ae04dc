// Access assertions for the one-port RAM wrapper.
module bgn_ram_1p_chk #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8
) (
    input wire              clk,
    input wire              ram_ce,
    input wire              ram_we,
    input wire [ADDR_W-1:0] ram_addr
);

  initial begin
    assert (DEPTH <= (1 << ADDR_W) && WIDTH > 0)
    else $fatal(1, "bgn_ram_1p: DEPTH does not fit ADDR_W");
  end

  // Enables come from flops that are random until the reset reaches them, so
  // the range checks start after the first cycle with no request
  reg armed;
  initial armed = 1'b0;
  always @(posedge clk) if (!ram_ce) armed <= 1'b1;

  // The macro has a single port, so ce and we are the whole request: it
  // must be known and in range whenever ce is asserted
  a_ce_known :
  assert property (@(posedge clk) !$isunknown(ram_ce));

  a_request_known :
  assert property (@(posedge clk) armed && ram_ce |-> !$isunknown({ram_we, ram_addr}));

  a_addr_range :
  assert property (@(posedge clk) armed && ram_ce |-> 32'(ram_addr) < DEPTH);

endmodule

bind bgn_ram_1p bgn_ram_1p_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_bgn_ram_1p_chk (
    .clk     (clk),
    .ram_ce  (ram_ce),
    .ram_we  (ram_we),
    .ram_addr(ram_addr)
);
