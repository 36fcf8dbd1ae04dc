// Column pipeline of the fast-path decoder, from descriptor to updated state.
`include "bgn_size.vh"

module bgn_hdd_col (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire [      `BGN_SIZE_Z_W-1:0] col_z,
    input  wire [ `BGN_SIZE_COL_BITS-1:0] col_syn0,
    input  wire [ `BGN_SIZE_COL_BITS-1:0] col_syn1,
    input  wire [  2*`BGN_SIZE_Z_MAX-1:0] col_cnt0,
    input  wire [  2*`BGN_SIZE_Z_MAX-1:0] col_cnt1,
    input  wire                           col_valid_s1,
    input  wire                           col_init_s1,
    input  wire                           col_first_s1,
    input  wire                           col_last_s1,
    input  wire [    `BGN_SIZE_COL_W-1:0] col_idx_s1,
    input  wire [`BGN_SIZE_COLDESC_W-1:0] col_desc_s1,
    output reg                            col_valid_s3,
    output reg                            col_init_s3,
    output reg  [    `BGN_SIZE_COL_W-1:0] col_idx_s3,
    input  wire [  8*`BGN_SIZE_Z_MAX-1:0] col_state_s4,  // {reliabilities, decisions}
    input  wire [ `BGN_SIZE_COL_BITS-1:0] col_page_s4,
    output reg                            col_valid_s4,
    output reg                            col_init_s4,
    output reg                            col_first_s4,
    output reg                            col_last_s4,
    output reg  [    `BGN_SIZE_COL_W-1:0] col_idx_s4,
    output reg  [`BGN_SIZE_COLDESC_W-1:0] col_desc_s4,
    output wire [  8*`BGN_SIZE_Z_MAX-1:0] col_next_s4,
    output wire [    `BGN_SIZE_Z_MAX-1:0] col_flag_s4
);

  `undef BGN_DEFS_VH
  `include "bgn_defs.vh"

  localparam integer SYM_W = BGN_GF_BITS;
  localparam integer LANES = BGN_Z_MAX;
  localparam integer DEC_W = BGN_COL_BITS;
  localparam integer REL_W = BGN_HDD_REL_W;
  localparam [REL_W-1:0] REL_MAX = BGN_HDD_REL_MAX[REL_W-1:0];
  localparam [REL_W-1:0] REL_INIT = BGN_HDD_REL_INIT[REL_W-1:0];
  localparam integer BASIS_W = SYM_W * SYM_W;
  localparam [SYM_W-1:0] POLY_LOW = BGN_GF_POLY[SYM_W-1:0];
  localparam integer CNT_W = BGN_HDD_CNT_W;
  localparam integer CNT_COL_W = CNT_W * LANES;
  localparam [CNT_W-1:0] CNT_ZERO = 2'd0;
  localparam [CNT_W-1:0] CNT_ONE = 2'd1;
  localparam [CNT_W-1:0] CNT_MANY = BGN_HDD_CNT_MANY[CNT_W-1:0];

  // One step of the basis: sym * x, with x^6 folded back as x + 1
  function [SYM_W-1:0] times_x;
    input [SYM_W-1:0] sym;
    begin
      times_x = {sym[SYM_W-2:0], 1'b0} ^ (sym[SYM_W-1] ? POLY_LOW : {SYM_W{1'b0}});
    end
  endfunction

  function [BASIS_W-1:0] basis_of;
    input [SYM_W-1:0] coef;
    integer k;
    begin
      basis_of[0+:SYM_W] = coef;
      for (k = 1; k < SYM_W; k = k + 1) begin
        basis_of[k*SYM_W+:SYM_W] = times_x(basis_of[(k-1)*SYM_W+:SYM_W]);
      end
    end
  endfunction

  // Product of sym and the coefficient whose basis products coef * x^k are given
  function [SYM_W-1:0] scale;
    input [SYM_W-1:0] sym;
    input [BASIS_W-1:0] basis;
    integer k;
    begin
      scale = {SYM_W{1'b0}};
      for (k = 0; k < SYM_W; k = k + 1) begin
        scale = scale ^ ({SYM_W{sym[k]}} & basis[k*SYM_W+:SYM_W]);
      end
    end
  endfunction

  // S1 DESCRIPTOR DECODE
  // Rotating the syndrome by Z - s brings check (c - s) mod Z to lane c
  reg  [BGN_SHIFT_W-1:0] back_shift_s1[0:BGN_LAYERS-1];
  wire [      SYM_W-1:0] coef_inv_s1  [0:BGN_LAYERS-1];
  reg  [      SYM_W-1:0] coef_s1      [0:BGN_LAYERS-1];

  genvar layer;
  generate
    for (layer = 0; layer < BGN_LAYERS; layer = layer + 1) begin : g_desc
      wire [BGN_ENTRY_W-1:0] entry_s1 = col_desc_s1[layer*BGN_ENTRY_W+:BGN_ENTRY_W];
      wire [BGN_SHIFT_W-1:0] shift_s1 = entry_s1[BGN_ENTRY_SHIFT_LSB+:BGN_SHIFT_W];

      always @(*) begin
        back_shift_s1[layer] = (shift_s1 == {BGN_SHIFT_W{1'b0}}) ? {BGN_SHIFT_W{1'b0}} :
            col_z - shift_s1;
        coef_s1[layer] = entry_s1[BGN_ENTRY_NZ_BIT] ? entry_s1[BGN_ENTRY_COEF_LSB+:SYM_W] :
            {SYM_W{1'b0}};
      end

      // A zero entry gets coefficient 0, so its vote equals the decision
      bgn_gf_inv u_inv (
          .gf_a  (coef_s1[layer]),
          .gf_inv(coef_inv_s1[layer])
      );
    end
  endgenerate

  // S2 SYNDROME ROTATION
  reg                      col_valid_s2;
  reg                      col_init_s2;
  reg                      col_first_s2;
  reg                      col_last_s2;
  reg  [    BGN_COL_W-1:0] col_idx_s2;
  reg  [BGN_COLDESC_W-1:0] col_desc_s2;
  reg  [  BGN_SHIFT_W-1:0] back_shift_s2[0:BGN_LAYERS-1];
  reg  [        SYM_W-1:0] coef_inv_s2  [0:BGN_LAYERS-1];
  wire [        DEC_W-1:0] syn_rot_s2   [0:BGN_LAYERS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_valid_s2 <= 1'b0;
    end else begin
      col_valid_s2 <= col_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (col_valid_s1) begin
      col_init_s2      <= col_init_s1;
      col_first_s2     <= col_first_s1;
      col_last_s2      <= col_last_s1;
      col_idx_s2       <= col_idx_s1;
      col_desc_s2      <= col_desc_s1;
      back_shift_s2[0] <= back_shift_s1[0];
      back_shift_s2[1] <= back_shift_s1[1];
      coef_inv_s2[0]   <= coef_inv_s1[0];
      coef_inv_s2[1]   <= coef_inv_s1[1];
    end
  end

  bgn_rot_col #(
      .LANES(LANES)
  ) u_rot0 (
      .rot_in   (col_syn0),
      .rot_z    (col_z),
      .rot_shift(back_shift_s2[0]),
      .rot_out  (syn_rot_s2[0])
  );

  bgn_rot_col #(
      .LANES(LANES)
  ) u_rot1 (
      .rot_in   (col_syn1),
      .rot_z    (col_z),
      .rot_shift(back_shift_s2[1]),
      .rot_out  (syn_rot_s2[1])
  );

  // S2 BASIS PRODUCTS
  // The inverse coefficient times x^0 to x^5 is formed once per column, so
  // every lane scales with AND and XOR only.
  wire [BASIS_W-1:0] basis_s2[0:BGN_LAYERS-1];

  assign basis_s2[0] = basis_of(coef_inv_s2[0]);
  assign basis_s2[1] = basis_of(coef_inv_s2[1]);

  // S3 SCALE BY INVERSE COEFFICIENT
  reg                      col_first_s3;
  reg                      col_last_s3;
  reg  [BGN_COLDESC_W-1:0] col_desc_s3;
  reg  [      BASIS_W-1:0] basis_s3     [0:BGN_LAYERS-1];
  reg  [        DEC_W-1:0] syn_rot_s3   [0:BGN_LAYERS-1];
  wire [        DEC_W-1:0] offset_s3    [0:BGN_LAYERS-1];
  reg  [  BGN_SHIFT_W-1:0] back_shift_s3[0:BGN_LAYERS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_valid_s3 <= 1'b0;
    end else begin
      col_valid_s3 <= col_valid_s2;
    end
  end

  always @(posedge clk) begin
    if (col_valid_s2) begin
      col_init_s3   <= col_init_s2;
      col_first_s3  <= col_first_s2;
      col_last_s3   <= col_last_s2;
      col_idx_s3    <= col_idx_s2;
      col_desc_s3   <= col_desc_s2;
      basis_s3[0]   <= basis_s2[0];
      basis_s3[1]   <= basis_s2[1];
      syn_rot_s3[0] <= syn_rot_s2[0];
      syn_rot_s3[1] <= syn_rot_s2[1];
      back_shift_s3[0] <= back_shift_s2[0];
      back_shift_s3[1] <= back_shift_s2[1];
    end
  end

  genvar scale_lane;
  generate
    for (scale_lane = 0; scale_lane < LANES; scale_lane = scale_lane + 1) begin : g_scale
      assign offset_s3[0][scale_lane*SYM_W+:SYM_W] = scale(
          syn_rot_s3[0][scale_lane*SYM_W+:SYM_W], basis_s3[0]
      );
      assign offset_s3[1][scale_lane*SYM_W+:SYM_W] = scale(
          syn_rot_s3[1][scale_lane*SYM_W+:SYM_W], basis_s3[1]
      );
    end
  endgenerate

  // S3 COUNT ROTATION
  // Counts ride in the low bits of symbol lanes so that the shared rotator can
  // be used. The upper bits of each lane are constant and drop out in synthesis.
  wire [DEC_W-1:0] cnt_lanes[0:BGN_LAYERS-1];
  wire [DEC_W-1:0] cnt_rot_s3[0:BGN_LAYERS-1];
  wire [CNT_COL_W-1:0] cnt_col_s3[0:BGN_LAYERS-1];

  genvar cnt_lane;
  generate
    for (cnt_lane = 0; cnt_lane < LANES; cnt_lane = cnt_lane + 1) begin : g_cnt_lane
      assign cnt_lanes[0][cnt_lane*SYM_W+:SYM_W] = {
        {(SYM_W - CNT_W) {1'b0}}, col_cnt0[cnt_lane*CNT_W+:CNT_W]
      };
      assign cnt_lanes[1][cnt_lane*SYM_W+:SYM_W] = {
        {(SYM_W - CNT_W) {1'b0}}, col_cnt1[cnt_lane*CNT_W+:CNT_W]
      };
      assign cnt_col_s3[0][cnt_lane*CNT_W+:CNT_W] = cnt_rot_s3[0][cnt_lane*SYM_W+:CNT_W];
      assign cnt_col_s3[1][cnt_lane*CNT_W+:CNT_W] = cnt_rot_s3[1][cnt_lane*SYM_W+:CNT_W];
    end
  endgenerate

  bgn_rot_col #(
      .LANES(LANES)
  ) u_cnt_rot0 (
      .rot_in   (cnt_lanes[0]),
      .rot_z    (col_z),
      .rot_shift(back_shift_s3[0]),
      .rot_out  (cnt_rot_s3[0])
  );

  bgn_rot_col #(
      .LANES(LANES)
  ) u_cnt_rot1 (
      .rot_in   (cnt_lanes[1]),
      .rot_z    (col_z),
      .rot_shift(back_shift_s3[1]),
      .rot_out  (cnt_rot_s3[1])
  );

  // S4 VOTES AND UPDATE
  // The vote of layer i differs from the decision by offset i, so a zero
  // offset is an agreeing vote.
  reg [DEC_W-1:0] offset_s4[0:BGN_LAYERS-1];
  reg [CNT_COL_W-1:0] cnt_s4[0:BGN_LAYERS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_valid_s4 <= 1'b0;
    end else begin
      col_valid_s4 <= col_valid_s3;
    end
  end

  always @(posedge clk) begin
    if (col_valid_s3) begin
      col_init_s4  <= col_init_s3;
      col_first_s4 <= col_first_s3;
      col_last_s4  <= col_last_s3;
      col_idx_s4   <= col_idx_s3;
      col_desc_s4  <= col_desc_s3;
      offset_s4[0] <= offset_s3[0];
      offset_s4[1] <= offset_s3[1];
      cnt_s4[0]    <= cnt_col_s3[0];
      cnt_s4[1]    <= cnt_col_s3[1];
    end
  end

  // New {reliability, decision} of one symbol from its state, both offsets and
  // the counts of its two checks
  function [REL_W+SYM_W-1:0] lane_update;
    input [SYM_W-1:0] dec;
    input [REL_W-1:0] rel;
    input [SYM_W-1:0] offset0;
    input [SYM_W-1:0] offset1;
    input [CNT_W-1:0] count0;
    input [CNT_W-1:0] count1;
    reg agree0;
    reg agree1;
    reg [CNT_W-1:0] count_against;
    reg [SYM_W-1:0] dec_next;
    reg [REL_W-1:0] rel_next;
    begin
      agree0        = (offset0 == {SYM_W{1'b0}});
      agree1        = (offset1 == {SYM_W{1'b0}});
      count_against = agree0 ? count1 : count0;
      dec_next      = dec;
      rel_next      = rel;
      if (agree0 && agree1) begin
        if (rel != REL_MAX) begin
          rel_next = rel + 1'b1;
        end
      end else if (agree0 || agree1) begin
        // One offset is zero, so the sum of both is the disagreeing vote
        if (rel == {REL_W{1'b0}}) begin
          if (count_against == CNT_ZERO) begin
            dec_next = dec ^ offset0 ^ offset1;
          end
        end else begin
          rel_next = rel - 1'b1;
        end
      end else if (offset0 == offset1) begin
        if (rel <= 2'd1) begin
          dec_next = dec ^ offset0;
          rel_next = {REL_W{1'b0}};
        end else begin
          rel_next = rel - 2'd2;
        end
      end else if (count0 == CNT_ONE && count1 == CNT_MANY) begin
        dec_next = dec ^ offset0;
        rel_next = {REL_W{1'b0}};
      end else if (count1 == CNT_ONE && count0 == CNT_MANY) begin
        dec_next = dec ^ offset1;
        rel_next = {REL_W{1'b0}};
      end else if (rel != {REL_W{1'b0}}) begin
        rel_next = rel - 1'b1;
      end
      lane_update = {rel_next, dec_next};
    end
  endfunction

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [SYM_W-1:0] lane_offset0 = offset_s4[0][lane*SYM_W+:SYM_W];
      wire [SYM_W-1:0] lane_offset1 = offset_s4[1][lane*SYM_W+:SYM_W];
      wire [REL_W+SYM_W-1:0] next = lane_update(
          col_state_s4[lane*SYM_W+:SYM_W],
          col_state_s4[DEC_W+lane*REL_W+:REL_W],
          lane_offset0,
          lane_offset1,
          cnt_s4[0][lane*CNT_W+:CNT_W],
          cnt_s4[1][lane*CNT_W+:CNT_W]
      );

      assign col_next_s4[lane*SYM_W+:SYM_W] = col_init_s4 ?
          col_page_s4[lane*SYM_W+:SYM_W] : next[SYM_W-1:0];
      assign col_next_s4[DEC_W+lane*REL_W+:REL_W] = col_init_s4 ? REL_INIT : next[SYM_W+:REL_W];

      // Both votes disagree. The initialization pass has no votes and counts nothing.
      assign col_flag_s4[lane] = !col_init_s4 && (lane_offset0 != {SYM_W{1'b0}}) &&
          (lane_offset1 != {SYM_W{1'b0}});
    end
  endgenerate

endmodule
