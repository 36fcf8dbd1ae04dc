// Input contract and report timing assertions for the syndrome tracker.
`include "bgn_size.vh"

module bgn_sch_syn_chk #(
    parameter integer LANES   = 16,
    parameter integer LATENCY = 3
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           ssyn_clear,
    input wire [      `BGN_SIZE_Z_W-1:0] ssyn_z,
    input wire                           ssyn_upd_valid,
    input wire [`BGN_SIZE_COLDESC_W-1:0] ssyn_upd_desc,
    input wire [                    7:0] ssyn_upd_base,
    input wire [              LANES-1:0] ssyn_upd_mask,
    input wire                           ssyn_upd_last,
    input wire                           ssyn_done_valid,
    input wire                           ssyn_done_zero
);

  localparam integer ENTRY_W = 15;
  localparam integer COEF_W = 6;
  localparam integer SHIFT_LSB = 6;
  localparam integer SHIFT_W = 8;
  localparam integer NZ_BIT = 14;
  localparam integer Z_MIN = 32;
  localparam integer Z_MAX = `BGN_SIZE_Z_MAX;

  function automatic bit entry_ok(input [ENTRY_W-1:0] entry, input [7:0] z);
    return !entry[NZ_BIT] || (entry[SHIFT_LSB+:SHIFT_W] < z && entry[COEF_W-1:0] != 0);
  endfunction

  // FRAMING
  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({ssyn_clear, ssyn_upd_valid}));

  a_upd_known :
  assert property (@(posedge clk) disable iff (!rst_n) ssyn_upd_valid |-> !$isunknown(
      {ssyn_z, ssyn_upd_desc, ssyn_upd_base, ssyn_upd_mask, ssyn_upd_last}
  ));

  // UPDATES
  a_upd_z :
  assert property (@(posedge clk) disable iff (!rst_n)
      ssyn_upd_valid |-> ssyn_z >= Z_MIN && ssyn_z <= Z_MAX);

  a_upd_base :
  assert property (@(posedge clk) disable iff (!rst_n) ssyn_upd_valid |-> ssyn_upd_base < ssyn_z);

  a_upd_entries :
  assert property (@(posedge clk) disable iff (!rst_n) ssyn_upd_valid |-> entry_ok(
      ssyn_upd_desc[0+:ENTRY_W], ssyn_z
  ) && entry_ok(
      ssyn_upd_desc[ENTRY_W+:ENTRY_W], ssyn_z
  ));

  // REPORTS
  a_done_follows_last :
  assert property (@(posedge clk) disable iff (!rst_n) ##LATENCY ssyn_done_valid |-> $past(
      ssyn_upd_valid && ssyn_upd_last, LATENCY
  ));

  a_done_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ssyn_done_valid));

  a_done_zero_known :
  assert property (@(posedge clk) disable iff (!rst_n) ssyn_done_valid |-> !$isunknown(
      ssyn_done_zero
  ));

endmodule

bind bgn_sch_syn bgn_sch_syn_chk #(
    .LANES  (LANES),
    .LATENCY(SCH_SYN_LATENCY)
) u_bgn_sch_syn_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ssyn_clear     (ssyn_clear),
    .ssyn_z         (ssyn_z),
    .ssyn_upd_valid (ssyn_upd_valid),
    .ssyn_upd_desc  (ssyn_upd_desc),
    .ssyn_upd_base  (ssyn_upd_base),
    .ssyn_upd_mask  (ssyn_upd_mask),
    .ssyn_upd_last  (ssyn_upd_last),
    .ssyn_done_valid(ssyn_done_valid),
    .ssyn_done_zero (ssyn_done_zero)
);
