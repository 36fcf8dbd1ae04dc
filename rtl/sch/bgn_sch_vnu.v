// Variable-node update of one slot of sixteen lanes.
module bgn_sch_vnu #(
    parameter integer LANES = 16
) (
    clk,
    rst_n,
    vnu_in_valid,
    vnu_in_c2v,
    vnu_in_v2c,
    vnu_in_coef,
    vnu_out_valid,
    vnu_out_c2v,
    vnu_out_post,
    vnu_out_floor,
    vnu_out_dec
);

  `include "bgn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire vnu_in_valid;
  input wire [LANES*BGN_MSG_W-1:0] vnu_in_c2v;
  input wire [LANES*BGN_MSG_W-1:0] vnu_in_v2c;
  input wire [BGN_GF_BITS-1:0] vnu_in_coef;
  output wire vnu_out_valid;
  output wire [LANES*BGN_C2V_W-1:0] vnu_out_c2v;
  output wire [LANES*BGN_POST_MSG_W-1:0] vnu_out_post;
  output wire [LANES*BGN_POST_W-1:0] vnu_out_floor;
  output wire [LANES*6-1:0] vnu_out_dec;

  // A slot presented in cycle t leaves in cycle t + SCH_VNU_LATENCY
  localparam integer SCH_VNU_LATENCY = 3;

  // VALID PIPELINE
  reg [SCH_VNU_LATENCY-1:0] vnu_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vnu_valid_q <= {SCH_VNU_LATENCY{1'b0}};
    end else begin
      vnu_valid_q <= {vnu_valid_q[SCH_VNU_LATENCY-2:0], vnu_in_valid};
    end
  end

  assign vnu_out_valid = vnu_valid_q[SCH_VNU_LATENCY-1];

  // COEFFICIENT INVERSE
  wire [BGN_GF_BITS-1:0] vnu_coef_inv;

  bgn_gf_inv u_inv (
      .gf_a  (vnu_in_coef),
      .gf_inv(vnu_coef_inv)
  );

  // LANES
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      bgn_sch_vnu_lane u_lane (
          .clk          (clk),
          .lane_c2v     (vnu_in_c2v[lane*BGN_MSG_W+:BGN_MSG_W]),
          .lane_v2c     (vnu_in_v2c[lane*BGN_MSG_W+:BGN_MSG_W]),
          .lane_coef_inv(vnu_coef_inv),
          .lane_c2v_word(vnu_out_c2v[lane*BGN_C2V_W+:BGN_C2V_W]),
          .lane_post    (vnu_out_post[lane*BGN_POST_MSG_W+:BGN_POST_MSG_W]),
          .lane_floor   (vnu_out_floor[lane*BGN_POST_W+:BGN_POST_W]),
          .lane_dec     (vnu_out_dec[lane*BGN_GF_BITS+:BGN_GF_BITS])
      );
    end
  endgenerate

endmodule
