// Incremental syndromes of both layers from decision changes, tested at layer boundaries.
`include "bgn_size.vh"

module bgn_sch_syn #(
    parameter integer LANES = 16
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           ssyn_clear,
    input  wire [      `BGN_SIZE_Z_W-1:0] ssyn_z,
    input  wire                           ssyn_upd_valid,
    input  wire [`BGN_SIZE_COLDESC_W-1:0] ssyn_upd_desc,
    input  wire [                    7:0] ssyn_upd_base,
    input  wire [              LANES-1:0] ssyn_upd_mask,
    input  wire [            LANES*6-1:0] ssyn_upd_old,
    input  wire [            LANES*6-1:0] ssyn_upd_new,
    input  wire                           ssyn_upd_last,
    output wire                           ssyn_done_valid,
    output wire                           ssyn_done_zero
);

  `include "bgn_defs.vh"

  // An update marked last in cycle t is reported in cycle t + SCH_SYN_LATENCY.
  // The stages below set it, and only the bound checker reads the value.
  // verilator lint_off UNUSEDPARAM
  localparam integer SCH_SYN_LATENCY = 3;
  // verilator lint_on UNUSEDPARAM
  localparam integer SYM_W = BGN_GF_BITS;
  localparam integer ROW_W = BGN_Z_W;
  localparam integer SYN_W = BGN_Z_MAX * SYM_W;
  localparam integer WIN_W = LANES * SYM_W;

  // DECISION CHANGES, STAGE 1
  wire [WIN_W-1:0] syn_delta_s0;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_delta
      assign syn_delta_s0[lane*SYM_W+:SYM_W] = ssyn_upd_mask[lane] ?
          (ssyn_upd_old[lane*SYM_W+:SYM_W] ^ ssyn_upd_new[lane*SYM_W+:SYM_W]) : {SYM_W{1'b0}};
    end
  endgenerate

  // Scaled changes and start row (base - s) mod Z, per layer
  wire [WIN_W-1:0] syn_scaled_s0[0:BGN_LAYERS-1];
  wire [ROW_W-1:0] syn_start_s0 [0:BGN_LAYERS-1];
  wire [ROW_W-1:0] syn_wrap_s0  [0:BGN_LAYERS-1];

  genvar layer;
  generate
    for (layer = 0; layer < BGN_LAYERS; layer = layer + 1) begin : g_layer_s0
      wire [BGN_ENTRY_W-1:0] entry = ssyn_upd_desc[layer*BGN_ENTRY_W+:BGN_ENTRY_W];
      wire                   entry_nz = entry[BGN_ENTRY_NZ_BIT];
      wire [BGN_GF_BITS-1:0] entry_coef = entry[BGN_ENTRY_COEF_LSB+:BGN_GF_BITS];
      wire [BGN_SHIFT_W-1:0] entry_shift = entry[BGN_ENTRY_SHIFT_LSB+:BGN_SHIFT_W];
      wire [        ROW_W:0] row_diff = {1'b0, ssyn_upd_base} - {1'b0, entry_shift};

      assign syn_start_s0[layer] = row_diff[ROW_W] ? (row_diff[ROW_W-1:0] + ssyn_z) : row_diff[ROW_W-1:0];
      assign syn_wrap_s0[layer] = ssyn_z - syn_start_s0[layer];

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_scale
        wire [SYM_W-1:0] product;

        bgn_gf_mul u_mul (
            .gf_a(syn_delta_s0[lane*SYM_W+:SYM_W]),
            .gf_b(entry_coef),
            .gf_p(product)
        );

        assign syn_scaled_s0[layer][lane*SYM_W+:SYM_W] = entry_nz ? product : {SYM_W{1'b0}};
      end
    end
  endgenerate

  // A clear drops every update presented before it, and an update in the
  // same cycle as the clear is applied to the cleared syndromes.
  reg syn_valid_s1;
  reg syn_last_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_valid_s1 <= 1'b0;
      syn_last_s1  <= 1'b0;
    end else begin
      syn_valid_s1 <= ssyn_upd_valid;
      syn_last_s1  <= ssyn_upd_valid && ssyn_upd_last;
    end
  end

  reg     [WIN_W-1:0] syn_scaled_s1[0:BGN_LAYERS-1];
  reg     [ROW_W-1:0] syn_start_s1 [0:BGN_LAYERS-1];
  reg     [ROW_W-1:0] syn_wrap_s1  [0:BGN_LAYERS-1];
  integer             i;

  always @(posedge clk) begin
    for (i = 0; i < BGN_LAYERS; i = i + 1) begin
      syn_scaled_s1[i] <= syn_scaled_s0[i];
      syn_start_s1[i]  <= syn_start_s0[i];
      syn_wrap_s1[i]   <= syn_wrap_s0[i];
    end
  end

  // ROTATE AND ACCUMULATE, STAGE 2
  wire [SYN_W-1:0] syn_flip_s1[0:BGN_LAYERS-1];

  generate
    for (layer = 0; layer < BGN_LAYERS; layer = layer + 1) begin : g_layer_s1
      bgn_sch_syn_rot u_rot (
          .rot_lanes(syn_scaled_s1[layer]),
          .rot_start(syn_start_s1[layer]),
          .rot_wrap (syn_wrap_s1[layer]),
          .rot_out  (syn_flip_s1[layer])
      );
    end
  endgenerate

  reg     [SYN_W-1:0] syn_q       [0:BGN_LAYERS-1];
  reg                 syn_last_s2;
  integer             l;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (l = 0; l < BGN_LAYERS; l = l + 1) begin
        syn_q[l] <= {SYN_W{1'b0}};
      end
      syn_last_s2 <= 1'b0;
    end else if (ssyn_clear) begin
      for (l = 0; l < BGN_LAYERS; l = l + 1) begin
        syn_q[l] <= {SYN_W{1'b0}};
      end
      syn_last_s2 <= 1'b0;
    end else begin
      if (syn_valid_s1) begin
        for (l = 0; l < BGN_LAYERS; l = l + 1) begin
          syn_q[l] <= syn_q[l] ^ syn_flip_s1[l];
        end
      end
      syn_last_s2 <= syn_last_s1;
    end
  end

  // ZERO TEST, STAGE 3
  wire syn_zero_s2 = (syn_q[0] == {SYN_W{1'b0}}) && (syn_q[1] == {SYN_W{1'b0}});

  reg  syn_done_valid_q;
  reg  syn_done_zero_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_done_valid_q <= 1'b0;
      syn_done_zero_q  <= 1'b0;
    end else begin
      syn_done_valid_q <= syn_last_s2 && !ssyn_clear;
      syn_done_zero_q  <= syn_zero_s2;
    end
  end

  assign ssyn_done_valid = syn_done_valid_q;
  assign ssyn_done_zero  = syn_done_zero_q;

endmodule
