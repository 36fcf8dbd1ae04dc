// Framing and message-form assertions for the v2c former.
module bgn_sch_v2c_chk #(
    parameter integer LANES   = 16,
    parameter integer LATENCY = 3,
    parameter integer COST_W  = 7
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           v2c_in_valid,
    input wire                           v2c_in_c2v_zero,
    input wire [                    5:0] v2c_in_coef,
    input wire                           v2c_out_valid,
    input wire [LANES*16*(6+COST_W)-1:0] v2c_out_msg
);

  localparam integer ENTRIES = 16;
  localparam integer SYM_W = 6;
  localparam integer ENTRY_W = SYM_W + COST_W;
  localparam integer MSG_W = ENTRIES * ENTRY_W;

  // Sorted, entry 0 at cost 0
  function automatic bit message_ok(input [MSG_W-1:0] msg);
    bit ok;
    ok = (msg[SYM_W+:COST_W] == 0);
    for (int k = 1; k < ENTRIES; k++) begin
      if (msg[k*ENTRY_W+SYM_W+:COST_W] < msg[(k-1)*ENTRY_W+SYM_W+:COST_W]) ok = 0;
    end
    return ok;
  endfunction

  // FRAMING
  a_in_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(v2c_in_valid));

  a_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) v2c_in_valid |-> !$isunknown(
      {v2c_in_c2v_zero, v2c_in_coef}
  ));

  a_in_coef :
  assert property (@(posedge clk) disable iff (!rst_n) v2c_in_valid |-> v2c_in_coef != 0);

  a_out_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ##LATENCY v2c_out_valid == $past(
      v2c_in_valid, LATENCY
  ));

  // MESSAGES
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      a_out_sorted :
      assert property (@(posedge clk) disable iff (!rst_n) v2c_out_valid |-> message_ok(
          v2c_out_msg[lane*MSG_W+:MSG_W]
      ));
    end
  endgenerate

endmodule

bind bgn_sch_v2c bgn_sch_v2c_chk #(
    .LANES  (LANES),
    .LATENCY(SCH_V2C_LATENCY),
    .COST_W (BGN_COST_W)
) u_bgn_sch_v2c_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .v2c_in_valid   (v2c_in_valid),
    .v2c_in_c2v_zero(v2c_in_c2v_zero),
    .v2c_in_coef    (v2c_in_coef),
    .v2c_out_valid  (v2c_out_valid),
    .v2c_out_msg    (v2c_out_msg)
);
