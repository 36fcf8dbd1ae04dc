// Rotate, scale and accumulate of one column word into both layer syndromes.
`include "bgn_size.vh"

module bgn_col_acc #(
    parameter integer LANES = `BGN_SIZE_Z_MAX
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           acc_clear,
    input  wire                           acc_valid,
    input  wire [ `BGN_SIZE_COL_BITS-1:0] acc_col,
    input  wire [`BGN_SIZE_COLDESC_W-1:0] acc_desc,
    input  wire [      `BGN_SIZE_Z_W-1:0] acc_z,
    output wire [ `BGN_SIZE_COL_BITS-1:0] acc_syn0,
    output wire [ `BGN_SIZE_COL_BITS-1:0] acc_syn1
);

  `include "bgn_defs.vh"

  // A beat presented in cycle t is part of acc_syn0/1 from cycle t + ACC_LATENCY.
  // Only the checker and the users read it.
  // verilator lint_off UNUSEDPARAM
  localparam integer ACC_LATENCY = 3;
  // verilator lint_on UNUSEDPARAM
  localparam integer SYM_W = BGN_GF_BITS;
  localparam integer USED_W = SYM_W * LANES;

  // INPUT STAGE
  reg                     acc_valid_s0;
  reg                     acc_clear_s0;
  reg [       USED_W-1:0] acc_col_s0;
  reg [BGN_COLDESC_W-1:0] acc_desc_s0;
  reg [      BGN_Z_W-1:0] acc_z_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_s0 <= 1'b0;
      acc_clear_s0 <= 1'b0;
    end else begin
      acc_valid_s0 <= acc_valid;
      acc_clear_s0 <= acc_clear;
    end
  end

  // Data stages load every cycle to keep enable muxes off the wide paths
  always @(posedge clk) begin
    acc_col_s0  <= acc_col[USED_W-1:0];
    acc_desc_s0 <= acc_desc;
    acc_z_s0    <= acc_z;
  end

  // ROTATE STAGE
  reg              acc_valid_s1;
  reg              acc_clear_s1;
  reg [USED_W-1:0] acc_rot_s1   [0:BGN_LAYERS-1];
  reg [ SYM_W-1:0] acc_coef_s1  [0:BGN_LAYERS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_s1 <= 1'b0;
      acc_clear_s1 <= 1'b0;
    end else begin
      acc_valid_s1 <= acc_valid_s0;
      acc_clear_s1 <= acc_clear_s0;
    end
  end

  genvar layer;
  generate
    for (layer = 0; layer < BGN_LAYERS; layer = layer + 1) begin : g_layer
      wire [BGN_ENTRY_W-1:0] entry_s0 = acc_desc_s0[layer*BGN_ENTRY_W+:BGN_ENTRY_W];
      wire                   nonzero_s0 = entry_s0[BGN_ENTRY_NZ_BIT];
      wire [BGN_SHIFT_W-1:0] shift_s0 = entry_s0[BGN_ENTRY_SHIFT_LSB+:BGN_SHIFT_W];
      wire [      SYM_W-1:0] coef_s0 = entry_s0[BGN_ENTRY_COEF_LSB+:SYM_W];
      wire [     USED_W-1:0] rotated_s0;
      wire [     USED_W-1:0] scaled_s1;

      bgn_rot_col #(
          .LANES(LANES)
      ) u_rot (
          .rot_in   (acc_col_s0),
          .rot_z    (acc_z_s0),
          .rot_shift(shift_s0),
          .rot_out  (rotated_s0)
      );

      // A zero entry contributes nothing, whatever its coefficient field holds
      always @(posedge clk) begin
        acc_rot_s1[layer]  <= rotated_s0;
        acc_coef_s1[layer] <= nonzero_s0 ? coef_s0 : {SYM_W{1'b0}};
      end

      // SCALE AND ACCUMULATE
      bgn_gf_mul_col #(
          .LANES(LANES)
      ) u_scale (
          .gf_col_in (acc_rot_s1[layer]),
          .gf_coef   (acc_coef_s1[layer]),
          .gf_col_out(scaled_s1)
      );

      reg [USED_W-1:0] syn_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          syn_q <= {USED_W{1'b0}};
        end else if (acc_clear_s1) begin
          syn_q <= acc_valid_s1 ? scaled_s1 : {USED_W{1'b0}};
        end else if (acc_valid_s1) begin
          syn_q <= syn_q ^ scaled_s1;
        end
      end
    end
  endgenerate

  // Lanes above LANES are tied to zero when the instance is narrower
  generate
    if (USED_W < BGN_COL_BITS) begin : g_pad
      assign acc_syn0 = {{(BGN_COL_BITS - USED_W) {1'b0}}, g_layer[0].syn_q};
      assign acc_syn1 = {{(BGN_COL_BITS - USED_W) {1'b0}}, g_layer[1].syn_q};
    end else begin : g_full
      assign acc_syn0 = g_layer[0].syn_q;
      assign acc_syn1 = g_layer[1].syn_q;
    end
  endgenerate

endmodule
