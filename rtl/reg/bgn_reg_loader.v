// Sequential legality check of one code before VALID is set.
`include "bgn_size.vh"

module bgn_reg_loader (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           ldr_start,    // pulse, geometry stable until ldr_done
    input  wire [      `BGN_SIZE_Z_W-1:0] ldr_z,
    input  wire [     `BGN_SIZE_NB_W-1:0] ldr_nb,
    input  wire [  `BGN_SIZE_GROUP_W-1:0] ldr_start0,
    input  wire [  `BGN_SIZE_GROUP_W-1:0] ldr_start1,
    output wire                           ldr_rd_en,
    output wire [    `BGN_SIZE_COL_W-1:0] ldr_rd_col,
    input  wire [`BGN_SIZE_COLDESC_W-1:0] ldr_rd_desc,  // column descriptor, the cycle after ldr_rd_en
    output reg                            ldr_done,
    output reg                            ldr_ok,
    output reg  [ `BGN_SIZE_REASON_W-1:0] ldr_reason,
    output wire                           ldr_busy
);

  `include "bgn_defs.vh"

  localparam integer REASONS = 9;

  localparam [7:0] REASON_Z = 8'd1;
  localparam [7:0] REASON_NB = 8'd2;
  localparam [7:0] REASON_PARITY = 8'd3;
  localparam [7:0] REASON_SHIFT = 8'd4;
  localparam [7:0] REASON_COEF = 8'd5;
  localparam [7:0] REASON_DATA_COL = 8'd6;
  localparam [7:0] REASON_WEIGHT = 8'd7;
  localparam [7:0] REASON_START = 8'd8;
  localparam [7:0] REASON_SINGULAR = 8'd9;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SCAN = 3'd1;
  localparam [2:0] ST_SUMMARY = 3'd2;
  localparam [2:0] ST_LOOP_SETUP = 3'd3;
  localparam [2:0] ST_ORDER = 3'd4;
  localparam [2:0] ST_FINISH = 3'd5;

  localparam integer CNT_W = BGN_NB_W + 1;
  localparam [BGN_Z_W-1:0] Z_MIN = BGN_Z_MIN[BGN_Z_W-1:0];
  localparam [BGN_Z_W-1:0] Z_MAX = BGN_Z_MAX[BGN_Z_W-1:0];
  localparam [BGN_NB_W-1:0] NB_MIN = BGN_NB_MIN[BGN_NB_W-1:0];
  localparam [BGN_NB_W-1:0] NB_MAX = BGN_NB_MAX[BGN_NB_W-1:0];

  reg [2:0] ldr_state_q;
  reg [BGN_NB_W-1:0] ldr_col_q;  // next column to request
  reg ldr_req_done_q;  // column Nb-1 requested, its descriptor still in flight
  reg ldr_data_valid_q;  // a descriptor arrives this cycle
  reg [BGN_NB_W-1:0] ldr_data_col_q;  // its column
  reg [REASONS:1] ldr_flags_q;
  reg [CNT_W-1:0] ldr_weight0_q;
  reg [CNT_W-1:0] ldr_weight1_q;
  reg [BGN_ENTRY_W-1:0] ldr_a_q;  // (0, Nb-2)
  reg [BGN_ENTRY_W-1:0] ldr_c_q;  // (1, Nb-2)
  reg [BGN_ENTRY_W-1:0] ldr_b_q;  // (0, Nb-1)
  reg [BGN_ENTRY_W-1:0] ldr_e_q;  // (1, Nb-1)
  reg [BGN_GF_BITS-1:0] ldr_gain_q;  // g
  reg [BGN_Z_W-1:0] ldr_dist_q;  // d
  reg [BGN_Z_W-1:0] ldr_acc_q;  // k * d mod Z
  reg [BGN_GF_BITS-1:0] ldr_power_q;  // g^k

  // GEOMETRY RULES
  wire [BGN_Z_W:0] ldr_groups = ({1'b0, ldr_z} + 9'd15) >> 4;
  wire ldr_z_bad = (ldr_z < Z_MIN) || (ldr_z > Z_MAX);
  wire ldr_nb_bad = (ldr_nb < NB_MIN) || (ldr_nb > NB_MAX);
  wire ldr_start_bad = ({5'd0, ldr_start0} >= ldr_groups) || ({5'd0, ldr_start1} >= ldr_groups);

  // SCAN OF THE COLUMN DESCRIPTORS
  wire [BGN_ENTRY_W-1:0] ldr_entry0 = ldr_rd_desc[BGN_ENTRY_W-1:0];
  wire [BGN_ENTRY_W-1:0] ldr_entry1 = ldr_rd_desc[2*BGN_ENTRY_W-1:BGN_ENTRY_W];
  wire ldr_nz0 = ldr_entry0[BGN_ENTRY_NZ_BIT];
  wire ldr_nz1 = ldr_entry1[BGN_ENTRY_NZ_BIT];
  wire [BGN_SHIFT_W-1:0] ldr_shift0 = ldr_entry0[BGN_ENTRY_SHIFT_LSB+:BGN_SHIFT_W];
  wire [BGN_SHIFT_W-1:0] ldr_shift1 = ldr_entry1[BGN_ENTRY_SHIFT_LSB+:BGN_SHIFT_W];
  wire [BGN_GF_BITS-1:0] ldr_coef0 = ldr_entry0[BGN_ENTRY_COEF_LSB+:BGN_GF_BITS];
  wire [BGN_GF_BITS-1:0] ldr_coef1 = ldr_entry1[BGN_ENTRY_COEF_LSB+:BGN_GF_BITS];

  wire [BGN_NB_W-1:0] ldr_p0_col = ldr_nb - 6'd2;
  wire [BGN_NB_W-1:0] ldr_p1_col = ldr_nb - 6'd1;
  wire ldr_last_request = (ldr_col_q == ldr_p1_col);
  wire ldr_shift_bad = (ldr_nz0 && (ldr_shift0 >= ldr_z)) || (ldr_nz1 && (ldr_shift1 >= ldr_z));
  wire ldr_coef_bad = (ldr_nz0 && (ldr_coef0 == 6'd0)) || (ldr_nz1 && (ldr_coef1 == 6'd0));
  wire ldr_empty_data_col = (ldr_data_col_q < ldr_p0_col) && !ldr_nz0 && !ldr_nz1;

  assign ldr_rd_en  = (ldr_state_q == ST_SCAN) && !ldr_req_done_q;
  assign ldr_rd_col = ldr_col_q;
  assign ldr_busy   = (ldr_state_q != ST_IDLE);

  // PARITY LOOP
  // g = h_B h_C / (h_E h_A) and d = (s_B - s_E + s_C - s_A) mod Z
  wire [BGN_GF_BITS-1:0] ldr_inv_a;
  wire [BGN_GF_BITS-1:0] ldr_inv_e;
  wire [BGN_GF_BITS-1:0] ldr_bc;
  wire [BGN_GF_BITS-1:0] ldr_ae_inv;
  wire [BGN_GF_BITS-1:0] ldr_gain;
  wire [BGN_GF_BITS-1:0] ldr_power_next;

  bgn_gf_inv u_inv_a (
      .gf_a  (ldr_a_q[BGN_ENTRY_COEF_LSB+:BGN_GF_BITS]),
      .gf_inv(ldr_inv_a)
  );

  bgn_gf_inv u_inv_e (
      .gf_a  (ldr_e_q[BGN_ENTRY_COEF_LSB+:BGN_GF_BITS]),
      .gf_inv(ldr_inv_e)
  );

  bgn_gf_mul u_mul_bc (
      .gf_a(ldr_b_q[BGN_ENTRY_COEF_LSB+:BGN_GF_BITS]),
      .gf_b(ldr_c_q[BGN_ENTRY_COEF_LSB+:BGN_GF_BITS]),
      .gf_p(ldr_bc)
  );

  bgn_gf_mul u_mul_ae (
      .gf_a(ldr_inv_a),
      .gf_b(ldr_inv_e),
      .gf_p(ldr_ae_inv)
  );

  bgn_gf_mul u_mul_gain (
      .gf_a(ldr_bc),
      .gf_b(ldr_ae_inv),
      .gf_p(ldr_gain)
  );

  bgn_gf_mul u_mul_power (
      .gf_a(ldr_power_q),
      .gf_b(ldr_gain_q),
      .gf_p(ldr_power_next)
  );

  // Shifts are below Z here, so each step needs one conditional correction
  wire [BGN_Z_W:0] ldr_diff_be = {1'b0, ldr_b_q[BGN_ENTRY_SHIFT_LSB+:BGN_SHIFT_W]} -
      {1'b0, ldr_e_q[BGN_ENTRY_SHIFT_LSB+:BGN_SHIFT_W]};
  wire [BGN_Z_W:0] ldr_diff_ca = {1'b0, ldr_c_q[BGN_ENTRY_SHIFT_LSB+:BGN_SHIFT_W]} -
      {1'b0, ldr_a_q[BGN_ENTRY_SHIFT_LSB+:BGN_SHIFT_W]};
  wire [BGN_Z_W-1:0] ldr_mod_be = ldr_diff_be[BGN_Z_W] ? ldr_diff_be[BGN_Z_W-1:0] + ldr_z :
      ldr_diff_be[BGN_Z_W-1:0];
  wire [BGN_Z_W-1:0] ldr_mod_ca = ldr_diff_ca[BGN_Z_W] ? ldr_diff_ca[BGN_Z_W-1:0] + ldr_z :
      ldr_diff_ca[BGN_Z_W-1:0];
  wire [BGN_Z_W:0] ldr_dist_sum = {1'b0, ldr_mod_be} + {1'b0, ldr_mod_ca};
  wire [BGN_Z_W-1:0] ldr_dist = (ldr_dist_sum >= {1'b0, ldr_z}) ?
      ldr_dist_sum[BGN_Z_W-1:0] - ldr_z : ldr_dist_sum[BGN_Z_W-1:0];

  // L is the first k >= 1 with k * d = 0 mod Z, so g^L is the power held when the sum wraps to zero
  wire [BGN_Z_W:0] ldr_acc_sum = {1'b0, ldr_acc_q} + {1'b0, ldr_dist_q};
  wire [BGN_Z_W-1:0] ldr_acc_next = (ldr_acc_sum >= {1'b0, ldr_z}) ?
      ldr_acc_sum[BGN_Z_W-1:0] - ldr_z : ldr_acc_sum[BGN_Z_W-1:0];

  // RESULT
  reg [BGN_REASON_W-1:0] ldr_first_reason;
  integer r;
  always @(*) begin
    ldr_first_reason = 8'd0;
    for (r = REASONS; r >= 1; r = r - 1) begin
      if (ldr_flags_q[r]) begin
        ldr_first_reason = r[7:0];
      end
    end
  end

  wire ldr_full_form = ldr_b_q[BGN_ENTRY_NZ_BIT];

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldr_state_q      <= ST_IDLE;
      ldr_col_q        <= {BGN_NB_W{1'b0}};
      ldr_data_valid_q <= 1'b0;
      ldr_req_done_q   <= 1'b0;
      ldr_data_col_q   <= {BGN_NB_W{1'b0}};
      ldr_flags_q      <= {REASONS{1'b0}};
      ldr_weight0_q    <= {CNT_W{1'b0}};
      ldr_weight1_q    <= {CNT_W{1'b0}};
      ldr_a_q          <= {BGN_ENTRY_W{1'b0}};
      ldr_b_q          <= {BGN_ENTRY_W{1'b0}};
      ldr_c_q          <= {BGN_ENTRY_W{1'b0}};
      ldr_e_q          <= {BGN_ENTRY_W{1'b0}};
      ldr_gain_q       <= {BGN_GF_BITS{1'b0}};
      ldr_dist_q       <= {BGN_Z_W{1'b0}};
      ldr_acc_q        <= {BGN_Z_W{1'b0}};
      ldr_power_q      <= {BGN_GF_BITS{1'b0}};
      ldr_done         <= 1'b0;
      ldr_ok           <= 1'b0;
      ldr_reason       <= 8'd0;
    end else begin
      ldr_done         <= 1'b0;
      ldr_data_valid_q <= ldr_rd_en;
      ldr_data_col_q   <= ldr_col_q;

      case (ldr_state_q)
        ST_IDLE: begin
          if (ldr_start) begin
            ldr_flags_q <= {REASONS{1'b0}};
            ldr_flags_q[REASON_Z] <= ldr_z_bad;
            ldr_flags_q[REASON_NB] <= ldr_nb_bad;
            ldr_flags_q[REASON_START] <= ldr_start_bad;
            ldr_weight0_q <= {CNT_W{1'b0}};
            ldr_weight1_q <= {CNT_W{1'b0}};
            ldr_a_q <= {BGN_ENTRY_W{1'b0}};
            ldr_b_q <= {BGN_ENTRY_W{1'b0}};
            ldr_c_q <= {BGN_ENTRY_W{1'b0}};
            ldr_e_q <= {BGN_ENTRY_W{1'b0}};
            ldr_col_q <= {BGN_NB_W{1'b0}};
            ldr_req_done_q <= 1'b0;
            // Out-of-range geometry would address other codes' rows, so skip the scan
            ldr_state_q <= (ldr_z_bad || ldr_nb_bad) ? ST_FINISH : ST_SCAN;
          end
        end

        ST_SCAN: begin
          if (ldr_rd_en) begin
            ldr_col_q <= ldr_col_q + 6'd1;
            ldr_req_done_q <= ldr_last_request;
          end

          if (ldr_data_valid_q) begin
            if (ldr_shift_bad) begin
              ldr_flags_q[REASON_SHIFT] <= 1'b1;
            end
            if (ldr_coef_bad) begin
              ldr_flags_q[REASON_COEF] <= 1'b1;
            end
            if (ldr_empty_data_col) begin
              ldr_flags_q[REASON_DATA_COL] <= 1'b1;
            end
            ldr_weight0_q <= ldr_weight0_q + {{(CNT_W - 1) {1'b0}}, ldr_nz0};
            ldr_weight1_q <= ldr_weight1_q + {{(CNT_W - 1) {1'b0}}, ldr_nz1};
            if (ldr_data_col_q == ldr_p0_col) begin
              ldr_a_q <= ldr_entry0;
              ldr_c_q <= ldr_entry1;
            end
            if (ldr_data_col_q == ldr_p1_col) begin
              ldr_b_q <= ldr_entry0;
              ldr_e_q <= ldr_entry1;
              ldr_state_q <= ST_SUMMARY;
            end
          end
        end

        ST_SUMMARY: begin
          if (!(ldr_a_q[BGN_ENTRY_NZ_BIT] && ldr_c_q[BGN_ENTRY_NZ_BIT] && ldr_e_q[BGN_ENTRY_NZ_BIT])) begin
            ldr_flags_q[REASON_PARITY] <= 1'b1;
          end
          if ((ldr_weight0_q < 7'd2) || (ldr_weight1_q < 7'd2)) begin
            ldr_flags_q[REASON_WEIGHT] <= 1'b1;
          end
          ldr_state_q <= ST_LOOP_SETUP;
        end

        ST_LOOP_SETUP: begin
          ldr_gain_q <= ldr_gain;
          ldr_dist_q <= ldr_dist;
          ldr_acc_q <= {BGN_Z_W{1'b0}};
          ldr_power_q <= 6'd1;
          // Only a full-form code that passes every other rule needs the loop
          ldr_state_q <= (ldr_full_form && (ldr_flags_q == {REASONS{1'b0}})) ? ST_ORDER : ST_FINISH;
        end

        ST_ORDER: begin
          ldr_acc_q   <= ldr_acc_next;
          ldr_power_q <= ldr_power_next;
          if (ldr_acc_next == {BGN_Z_W{1'b0}}) begin
            if (ldr_power_next == 6'd1) begin
              ldr_flags_q[REASON_SINGULAR] <= 1'b1;
            end
            ldr_state_q <= ST_FINISH;
          end
        end

        default: begin
          ldr_done    <= 1'b1;
          ldr_ok      <= (ldr_flags_q == {REASONS{1'b0}});
          ldr_reason  <= ldr_first_reason;
          ldr_state_q <= ST_IDLE;
        end
      endcase
    end
  end

endmodule
