// Sixteen EMS check-node lanes run in lockstep on one shared framing.
module bgn_cnu #(
    parameter integer LANES = 16  // fewer only for quick simulation builds
) (
    clk,
    rst_n,
    cnu_flush,
    cnu_in_valid,
    cnu_in_first,
    cnu_in_last,
    cnu_in_msg,
    cnu_out_valid,
    cnu_out_first,
    cnu_out_last,
    cnu_out_c2v,
    cnu_out_v2c
);

  `include "bgn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire cnu_flush;
  input wire cnu_in_valid;
  input wire cnu_in_first;
  input wire cnu_in_last;
  input wire [LANES*BGN_MSG_W-1:0] cnu_in_msg;
  output wire cnu_out_valid;
  output wire cnu_out_first;
  output wire cnu_out_last;
  output wire [LANES*BGN_MSG_W-1:0] cnu_out_c2v;
  output wire [LANES*BGN_MSG_W-1:0] cnu_out_v2c;

  // LANES
  wire [LANES-1:0] lane_valid;
  wire [LANES-1:0] lane_first;
  wire [LANES-1:0] lane_last;

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      bgn_cnu_lane u_lane (
          .clk          (clk),
          .rst_n        (rst_n),
          .cnu_flush    (cnu_flush),
          .cnu_in_valid (cnu_in_valid),
          .cnu_in_first (cnu_in_first),
          .cnu_in_last  (cnu_in_last),
          .cnu_in_msg   (cnu_in_msg[l*BGN_MSG_W+:BGN_MSG_W]),
          .cnu_out_valid(lane_valid[l]),
          .cnu_out_first(lane_first[l]),
          .cnu_out_last (lane_last[l]),
          .cnu_out_c2v  (cnu_out_c2v[l*BGN_MSG_W+:BGN_MSG_W]),
          .cnu_out_v2c  (cnu_out_v2c[l*BGN_MSG_W+:BGN_MSG_W])
      );
    end
  endgenerate

  // Every lane sees the same framing, so the lanes agree and their flags are
  // combined only to give each a load.
  assign cnu_out_valid = |lane_valid;
  assign cnu_out_first = |lane_first;
  assign cnu_out_last  = |lane_last;

endmodule
