// v2c messages of one slot, sixteen lanes, from posteriors and stored c2v.
module bgn_sch_v2c #(
    parameter integer LANES = 16
) (
    clk,
    rst_n,
    v2c_in_valid,
    v2c_in_post,
    v2c_in_c2v,
    v2c_in_c2v_zero,
    v2c_in_coef,
    v2c_out_valid,
    v2c_out_msg
);

  `include "bgn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire v2c_in_valid;
  input wire [LANES*BGN_POST_MSG_W-1:0] v2c_in_post;
  input wire [LANES*BGN_C2V_W-1:0] v2c_in_c2v;
  input wire v2c_in_c2v_zero;
  input wire [BGN_GF_BITS-1:0] v2c_in_coef;
  output wire v2c_out_valid;
  output wire [LANES*BGN_MSG_W-1:0] v2c_out_msg;

  // A slot presented in cycle t leaves in cycle t + SCH_V2C_LATENCY
  localparam integer SCH_V2C_LATENCY = 3;

  // VALID PIPELINE
  reg [SCH_V2C_LATENCY-1:0] v2c_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v2c_valid_q <= {SCH_V2C_LATENCY{1'b0}};
    end else begin
      v2c_valid_q <= {v2c_valid_q[SCH_V2C_LATENCY-2:0], v2c_in_valid};
    end
  end

  assign v2c_out_valid = v2c_valid_q[SCH_V2C_LATENCY-1];

  // LANES
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      bgn_sch_v2c_lane u_lane (
          .clk          (clk),
          .lane_post    (v2c_in_post[lane*BGN_POST_MSG_W+:BGN_POST_MSG_W]),
          .lane_c2v     (v2c_in_c2v[lane*BGN_C2V_W+:BGN_C2V_W]),
          .lane_c2v_zero(v2c_in_c2v_zero),
          .lane_coef    (v2c_in_coef),
          .lane_msg     (v2c_out_msg[lane*BGN_MSG_W+:BGN_MSG_W])
      );
    end
  endgenerate

endmodule
