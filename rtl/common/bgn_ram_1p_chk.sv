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

  // The macro has a single port, so ce and we are the whole request: it
  // must be known and in range whenever ce is asserted
  a_ce_known :
  assert property (@(posedge clk) !$isunknown(ram_ce));

  a_request_known :
  assert property (@(posedge clk) ram_ce |-> !$isunknown({ram_we, ram_addr}));

  a_addr_range :
  assert property (@(posedge clk) ram_ce |-> ram_addr < DEPTH);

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
