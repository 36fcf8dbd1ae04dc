// Per-check count of symbols whose two votes both disagree with their decision.
`include "bgn_size.vh"

module bgn_hdd_cnt (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           cnt_clear,
    input  wire                           cnt_valid,
    input  wire [    `BGN_SIZE_Z_MAX-1:0] cnt_flags,
    input  wire [`BGN_SIZE_COLDESC_W-1:0] cnt_desc,
    input  wire [      `BGN_SIZE_Z_W-1:0] cnt_z,
    output wire [  2*`BGN_SIZE_Z_MAX-1:0] cnt_sum0,
    output wire [  2*`BGN_SIZE_Z_MAX-1:0] cnt_sum1
);

  `undef BGN_DEFS_VH
  `include "bgn_defs.vh"

  // A flag presented in cycle t is part of cnt_sum0/1 from cycle t + 3, as in bgn_col_acc
  localparam integer SYM_W = BGN_GF_BITS;
  localparam integer LANES = BGN_Z_MAX;
  localparam integer CNT_W = BGN_HDD_CNT_W;
  localparam [CNT_W-1:0] CNT_MANY = BGN_HDD_CNT_MANY[CNT_W-1:0];

  // INPUT STAGE
  reg                     cnt_valid_s0;
  reg                     cnt_clear_s0;
  reg [        LANES-1:0] cnt_flags_s0;
  reg [BGN_COLDESC_W-1:0] cnt_desc_s0;
  reg [      BGN_Z_W-1:0] cnt_z_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_valid_s0 <= 1'b0;
      cnt_clear_s0 <= 1'b0;
    end else begin
      cnt_valid_s0 <= cnt_valid;
      cnt_clear_s0 <= cnt_clear;
    end
  end

  always @(posedge clk) begin
    cnt_flags_s0 <= cnt_flags;
    cnt_desc_s0  <= cnt_desc;
    cnt_z_s0     <= cnt_z;
  end

  // Flags ride in bit 0 of symbol lanes so that the shared rotator can be used.
  // The other five bits of each lane are constant and drop out in synthesis.
  wire [SYM_W*LANES-1:0] flag_lanes_s0;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_pack
      assign flag_lanes_s0[lane*SYM_W+:SYM_W] = {{(SYM_W - 1) {1'b0}}, cnt_flags_s0[lane]};
    end
  endgenerate

  // ROTATE STAGE
  reg cnt_valid_s1;
  reg cnt_clear_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_valid_s1 <= 1'b0;
      cnt_clear_s1 <= 1'b0;
    end else begin
      cnt_valid_s1 <= cnt_valid_s0;
      cnt_clear_s1 <= cnt_clear_s0;
    end
  end

  genvar layer;
  generate
    for (layer = 0; layer < BGN_LAYERS; layer = layer + 1) begin : g_layer
      wire [BGN_ENTRY_W-1:0] entry_s0 = cnt_desc_s0[layer*BGN_ENTRY_W+:BGN_ENTRY_W];
      wire                   nonzero_s0 = entry_s0[BGN_ENTRY_NZ_BIT];
      wire [BGN_SHIFT_W-1:0] shift_s0 = entry_s0[BGN_ENTRY_SHIFT_LSB+:BGN_SHIFT_W];
      wire [SYM_W*LANES-1:0] rotated_s0;
      reg  [      LANES-1:0] check_flags_s1;
      wire [CNT_W*LANES-1:0] count_q;

      bgn_rot_col #(
          .LANES(LANES)
      ) u_rot (
          .rot_in   (flag_lanes_s0),
          .rot_z    (cnt_z_s0),
          .rot_shift(shift_s0),
          .rot_out  (rotated_s0)
      );

      // A zero entry has no checks in this layer
      integer check;
      always @(posedge clk) begin
        for (check = 0; check < LANES; check = check + 1) begin
          check_flags_s1[check] <= nonzero_s0 && rotated_s0[check*SYM_W];
        end
      end

      // SATURATING ACCUMULATE
      // One block per check, so that no loop index sits in an asynchronously reset block
      genvar row;
      for (row = 0; row < LANES; row = row + 1) begin : g_row
        reg  [CNT_W-1:0] row_count_q;
        wire             row_flag_s1 = check_flags_s1[row];

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            row_count_q <= {CNT_W{1'b0}};
          end else if (cnt_clear_s1) begin
            row_count_q <= {{(CNT_W - 1) {1'b0}}, cnt_valid_s1 && row_flag_s1};
          end else if (cnt_valid_s1 && row_flag_s1 && (row_count_q != CNT_MANY)) begin
            row_count_q <= row_count_q + 1'b1;
          end
        end

        assign count_q[row*CNT_W+:CNT_W] = row_count_q;
      end
    end
  endgenerate

  assign cnt_sum0 = g_layer[0].count_q;
  assign cnt_sum1 = g_layer[1].count_q;

endmodule
