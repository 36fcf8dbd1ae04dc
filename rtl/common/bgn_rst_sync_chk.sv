// Assertion and release assertions for the reset synchronizer.
module bgn_rst_sync_chk #(
    parameter integer STAGES = 2
) (
    input wire clk,
    input wire rst_n_in,
    input wire rst_n_out
);

  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "bgn_rst_sync: STAGES must be at least 2");
  end

  // Output follows an asserted input at once, checked on both clock edges
  a_assert_async :
  assert property (@(posedge clk) !rst_n_in |-> !rst_n_out);

  a_assert_async_low :
  assert property (@(negedge clk) !rst_n_in |-> !rst_n_out);

  // Release only after STAGES clean rising edges
  a_release :
  assert property (@(posedge clk) $rose(rst_n_out) |-> $past(rst_n_in, STAGES - 1));

endmodule

bind bgn_rst_sync bgn_rst_sync_chk #(
    .STAGES(STAGES)
) u_bgn_rst_sync_chk (
    .clk      (clk),
    .rst_n_in (rst_n_in),
    .rst_n_out(rst_n_out)
);
