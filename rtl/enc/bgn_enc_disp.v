// Encode job dispatch: geometry, read request and the parity solve constants of each job.
`include "bgn_size.vh"

module bgn_enc_disp (
    input  wire                              clk,
    input  wire                              rst_n,
    // job queue
    input  wire                              enc_job_valid,
    output wire                              enc_job_ready,
    input  wire [       `BGN_SIZE_JOB_W-1:0] enc_job_data,
    input  wire [        `BGN_SIZE_TAGS-1:0] cmd_kill_mask,
    input  wire [        `BGN_SIZE_TAGS-1:0] cmd_kill_timeout,
    // code geometry of every code
    input  wire [   `BGN_SIZE_Z_TABLE_W-1:0] reg_code_z,
    input  wire [  `BGN_SIZE_NB_TABLE_W-1:0] reg_code_nb,
    // column descriptor port, shared with the front end
    output wire                              disp_col_req,
    output wire [  `BGN_SIZE_CODE_IDX_W-1:0] disp_col_code,
    output wire [       `BGN_SIZE_COL_W-1:0] disp_col_idx,
    input  wire [   `BGN_SIZE_COLDESC_W-1:0] reg_enc_col_desc,
    // read request
    output wire                              disp_rd_valid,
    input  wire                              disp_rd_ready,
    output wire [  `BGN_SIZE_BUF_ADDR_W-1:0] disp_rd_addr,
    output wire [     `BGN_SIZE_BEATS_W-1:0] disp_rd_beats,
    // frame order record for the output stage
    output wire                              disp_info_valid,
    input  wire                              disp_info_ready,
    output wire                              disp_info_frame,        // 0: killed before its read request, completion only
    output wire [       `BGN_SIZE_TAG_W-1:0] disp_info_tag,
    output wire [`BGN_SIZE_CPL_STATUS_W-1:0] disp_info_status,
    output wire [     `BGN_SIZE_BEATS_W-1:0] disp_info_data_beats,   // beats sent straight from the data buffer
    output wire [     `BGN_SIZE_BEATS_W-1:0] disp_info_frame_beats,
    // job for the front end
    output wire                              disp_job_valid,
    input  wire                              fe_job_ready,
    output wire [       `BGN_SIZE_TAG_W-1:0] disp_job_tag,
    output wire [  `BGN_SIZE_CODE_IDX_W-1:0] disp_job_code,
    output wire [         `BGN_SIZE_Z_W-1:0] disp_job_z,
    output wire [        `BGN_SIZE_NB_W-1:0] disp_job_nb,
    output wire [     `BGN_SIZE_BEATS_W-1:0] disp_job_read_beats,
    output wire [     `BGN_SIZE_BYTES_W-1:0] disp_job_crc_pos,       // CRC byte offset in the last read beat, 1..32
    output wire                              disp_job_extra,         // one more data beat after the last read beat
    output wire [     `BGN_SIZE_BEATS_W-1:0] disp_job_data_beats,
    output wire [                       7:0] disp_job_tail_bits,     // data bits in the beat shared with parity
    // parity solve constants
    output wire                              disp_full,
    output wire [     `BGN_SIZE_GF_BITS-1:0] disp_coef_a,            // h_A^-1, times (1 + g^L)^-1 for the full form
    output wire [         `BGN_SIZE_Z_W-1:0] disp_shift_a,           // -s_A mod Z
    output wire [     `BGN_SIZE_GF_BITS-1:0] disp_coef_b,
    output wire [         `BGN_SIZE_Z_W-1:0] disp_shift_b,
    output wire [     `BGN_SIZE_GF_BITS-1:0] disp_coef_e,            // h_E^-1
    output wire [         `BGN_SIZE_Z_W-1:0] disp_shift_e,           // -s_E mod Z
    output wire [     `BGN_SIZE_GF_BITS-1:0] disp_coef_ce,           // h_C h_E^-1
    output wire [         `BGN_SIZE_Z_W-1:0] disp_shift_ce,          // s_C - s_E mod Z
    output wire [     `BGN_SIZE_GF_BITS-1:0] disp_loop_g,
    output wire [         `BGN_SIZE_Z_W-1:0] disp_loop_d,
    output wire [         `BGN_SIZE_Z_W-1:0] disp_loop_l
);

  `include "bgn_defs.vh"

  localparam integer SYM_W = BGN_GF_BITS;
  localparam integer Z_W = BGN_Z_W;
  localparam integer K_W = $clog2((BGN_NB_MAX - 2) * BGN_Z_MAX + 1);  // data symbols
  localparam integer BITS_W = $clog2(BGN_PLANE_BITS_MAX + 1);  // data or codeword bits
  localparam integer BYTES_W = BITS_W - 3;
  localparam integer BEATS_W = BGN_BEATS_W;
  localparam integer STEP_W = 3;
  localparam [BYTES_W-1:0] CRC_BYTES = 4;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_DESC0 = 4'd1;  // request the p0 column
  localparam [3:0] ST_DESC1 = 4'd2;  // request the p1 column, take p0
  localparam [3:0] ST_DESC2 = 4'd3;  // take p1
  localparam [3:0] ST_COUNT = 4'd4;
  localparam [3:0] ST_CONST0 = 4'd5;
  localparam [3:0] ST_CONST1 = 4'd6;
  localparam [3:0] ST_GCD = 4'd7;
  localparam [3:0] ST_DIV = 4'd8;
  localparam [3:0] ST_POW = 4'd9;
  localparam [3:0] ST_SCALE = 4'd10;
  localparam [3:0] ST_DONE = 4'd11;
  localparam [3:0] ST_DROP = 4'd12;  // killed before the read request, write the record

  reg  [               3:0] state_q;

  // JOB ACCEPT
  wire [     BGN_TAG_W-1:0] in_tag = enc_job_data[BGN_JOB_TAG_LSB+:BGN_TAG_W];
  wire [BGN_CODE_IDX_W-1:0] in_code = enc_job_data[BGN_JOB_CODE_LSB+:BGN_CODE_IDX_W];
  wire [BGN_BUF_ADDR_W-1:0] in_addr = enc_job_data[BGN_JOB_ADDR_LSB+:BGN_BUF_ADDR_W];
  wire                      in_killed = cmd_kill_mask[in_tag];
  wire                      in_timeout = cmd_kill_timeout[in_tag];

  // A killed job leaves the queue only when its completion record can be written
  assign enc_job_ready = (state_q == ST_IDLE) && disp_info_ready;
  wire                      job_take = enc_job_valid && enc_job_ready;
  wire                      job_start = job_take && !in_killed;

  reg  [     BGN_TAG_W-1:0] tag_q;
  reg  [BGN_CODE_IDX_W-1:0] code_q;
  reg  [BGN_BUF_ADDR_W-1:0] addr_q;
  reg  [           Z_W-1:0] z_q;
  reg  [      BGN_NB_W-1:0] nb_q;

  wire [           Z_W-1:0] sel_z = reg_code_z[in_code*Z_W+:Z_W];
  wire [      BGN_NB_W-1:0] sel_nb = reg_code_nb[in_code*BGN_NB_W+:BGN_NB_W];

  reg                       tag_killed_q;
  wire                      tag_timeout = cmd_kill_timeout[tag_q];

  always @(posedge clk) begin
    if (job_start) begin
      tag_q  <= in_tag;
      code_q <= in_code;
      addr_q <= in_addr;
      z_q    <= sel_z;
      nb_q   <= sel_nb;
    end
  end

  // PARITY COLUMN DESCRIPTORS
  assign disp_col_req  = (state_q == ST_DESC0) || (state_q == ST_DESC1);
  assign disp_col_code = code_q;
  assign disp_col_idx  = (state_q == ST_DESC0) ? nb_q - 6'd2 : nb_q - 6'd1;

  localparam integer ENTRY_W = BGN_ENTRY_W - 1;  // coefficient and shift

  reg [ENTRY_W-1:0] entry_a_q;  // layer 0, p0
  reg [ENTRY_W-1:0] entry_c_q;  // layer 1, p0
  reg [ENTRY_W-1:0] entry_b_q;  // layer 0, p1
  reg [ENTRY_W-1:0] entry_e_q;  // layer 1, p1
  reg               full_q;  // all four parity entries are nonzero

  always @(posedge clk) begin
    if (state_q == ST_DESC1) begin
      entry_a_q <= reg_enc_col_desc[0+:ENTRY_W];
      entry_c_q <= reg_enc_col_desc[BGN_ENTRY_W+:ENTRY_W];
    end
    if (state_q == ST_DESC2) begin
      entry_b_q <= reg_enc_col_desc[0+:ENTRY_W];
      entry_e_q <= reg_enc_col_desc[BGN_ENTRY_W+:ENTRY_W];
      full_q    <= reg_enc_col_desc[BGN_ENTRY_NZ_BIT];
    end
  end

  wire [SYM_W-1:0] coef_a_raw = entry_a_q[BGN_ENTRY_COEF_LSB+:SYM_W];
  wire [SYM_W-1:0] coef_b_raw = entry_b_q[BGN_ENTRY_COEF_LSB+:SYM_W];
  wire [SYM_W-1:0] coef_c_raw = entry_c_q[BGN_ENTRY_COEF_LSB+:SYM_W];
  wire [SYM_W-1:0] coef_e_raw = entry_e_q[BGN_ENTRY_COEF_LSB+:SYM_W];
  wire [Z_W-1:0] shift_a_raw = entry_a_q[BGN_ENTRY_SHIFT_LSB+:Z_W];
  wire [Z_W-1:0] shift_b_raw = entry_b_q[BGN_ENTRY_SHIFT_LSB+:Z_W];
  wire [Z_W-1:0] shift_c_raw = entry_c_q[BGN_ENTRY_SHIFT_LSB+:Z_W];
  wire [Z_W-1:0] shift_e_raw = entry_e_q[BGN_ENTRY_SHIFT_LSB+:Z_W];

  // FRAME GEOMETRY
  reg [K_W-1:0] data_syms_q;
  reg [BITS_W-1:0] data_bits_q;
  reg [BITS_W-1:0] frame_bits_q;

  wire [K_W-1:0] data_cols = {{(K_W - BGN_NB_W) {1'b0}}, nb_q - 6'd2};
  wire [BITS_W-1:0] data_bits = {data_syms_q, 2'b00} + {1'b0, data_syms_q, 1'b0};
  wire [ BITS_W-1:0] parity_bits = {{(BITS_W - Z_W - 4) {1'b0}}, z_q, 3'b000} +
      {{(BITS_W - Z_W - 3) {1'b0}}, z_q, 2'b00};
  wire [BYTES_W-1:0] read_bytes = data_bits_q[BITS_W-1:3] - CRC_BYTES;
  wire [BEATS_W-1:0] full_beats = {{(BEATS_W + 8 - BITS_W) {1'b0}}, data_bits_q[BITS_W-1:8]};
  wire [BEATS_W-1:0] tail_bits = data_bits_q[7:0];
  wire [BEATS_W-1:0] data_beats = full_beats + {{(BEATS_W - 1) {1'b0}}, tail_bits != 8'd0};

  reg [BEATS_W-1:0] read_beats_q;
  reg [BGN_BYTES_W-1:0] crc_pos_q;
  reg [BEATS_W-1:0] data_beats_q;
  reg [BEATS_W-1:0] full_beats_q;
  reg [BEATS_W-1:0] tail_bits_q;
  reg [BEATS_W-1:0] frame_beats_q;

  always @(posedge clk) begin
    if (state_q == ST_DESC0) begin
      data_syms_q <= data_cols * {{(K_W - Z_W) {1'b0}}, z_q};
    end
    if (state_q == ST_DESC1) begin
      data_bits_q <= data_bits;
    end
    if (state_q == ST_DESC2) begin
      frame_bits_q <= data_bits_q + parity_bits;
    end
    if (state_q == ST_COUNT) begin
      read_beats_q <= {{(BEATS_W + 5 - BYTES_W) {1'b0}}, read_bytes[BYTES_W-1:5]} +
          {{(BEATS_W - 1) {1'b0}}, read_bytes[4:0] != 5'd0};
      crc_pos_q <= (read_bytes[4:0] == 5'd0) ? 6'd32 : {1'b0, read_bytes[4:0]};
      data_beats_q <= data_beats;
      full_beats_q <= full_beats;
      tail_bits_q <= tail_bits;
      frame_beats_q <= {{(BEATS_W + 8 - BITS_W) {1'b0}}, frame_bits_q[BITS_W-1:8]} +
          {{(BEATS_W - 1) {1'b0}}, frame_bits_q[7:0] != 8'd0};
    end
  end

  // LOOP OFFSET AND SHIFTS
  // d = s_B + s_C - s_A - s_E mod Z, with both sums below 2Z
  wire [Z_W:0] sum_bc = {1'b0, shift_b_raw} + {1'b0, shift_c_raw};
  wire [Z_W:0] sum_ae = {1'b0, shift_a_raw} + {1'b0, shift_e_raw};
  wire [Z_W:0] z_wide = {1'b0, z_q};
  wire sum_up = (sum_bc >= sum_ae);
  wire [Z_W:0] sum_diff = sum_up ? sum_bc - sum_ae : sum_ae - sum_bc;
  wire [Z_W:0] diff_mod = (sum_diff >= z_wide) ? sum_diff - z_wide : sum_diff;
  wire [Z_W-1:0] loop_d = (sum_up || diff_mod == {(Z_W + 1) {1'b0}}) ? diff_mod[Z_W-1:0] :
      z_q - diff_mod[Z_W-1:0];

  wire [Z_W-1:0] shift_a_neg = (shift_a_raw == {Z_W{1'b0}}) ? {Z_W{1'b0}} : z_q - shift_a_raw;
  wire [Z_W-1:0] shift_e_neg = (shift_e_raw == {Z_W{1'b0}}) ? {Z_W{1'b0}} : z_q - shift_e_raw;
  wire [Z_W-1:0] shift_ce = (shift_c_raw >= shift_e_raw) ? shift_c_raw - shift_e_raw :
      shift_c_raw + z_q - shift_e_raw;

  reg [Z_W-1:0] loop_d_q;
  reg [Z_W-1:0] shift_a_q;
  reg [Z_W-1:0] shift_e_q;
  reg [Z_W-1:0] shift_ce_q;

  // FIELD CONSTANTS
  reg [SYM_W-1:0] inv_a_q;
  reg [SYM_W-1:0] inv_e_q;
  reg [SYM_W-1:0] coef_ce_q;
  reg [SYM_W-1:0] loop_g_q;
  reg [SYM_W-1:0] coef_a_q;
  wire [SYM_W-1:0] inv_a;
  wire [SYM_W-1:0] inv_e;
  wire [SYM_W-1:0] coef_ce;
  wire [SYM_W-1:0] prod_bc;
  wire [SYM_W-1:0] prod_ae_inv;
  wire [SYM_W-1:0] loop_g;

  bgn_gf_inv u_inv_a (
      .gf_a  (coef_a_raw),
      .gf_inv(inv_a)
  );

  bgn_gf_inv u_inv_e (
      .gf_a  (coef_e_raw),
      .gf_inv(inv_e)
  );

  bgn_gf_mul u_mul_ce (
      .gf_a(coef_c_raw),
      .gf_b(inv_e_q),
      .gf_p(coef_ce)
  );

  bgn_gf_mul u_mul_bc (
      .gf_a(coef_b_raw),
      .gf_b(coef_c_raw),
      .gf_p(prod_bc)
  );

  bgn_gf_mul u_mul_ae (
      .gf_a(inv_a_q),
      .gf_b(inv_e_q),
      .gf_p(prod_ae_inv)
  );

  bgn_gf_mul u_mul_g (
      .gf_a(prod_bc),
      .gf_b(prod_ae_inv),
      .gf_p(loop_g)
  );

  always @(posedge clk) begin
    if (state_q == ST_CONST0) begin
      inv_a_q    <= inv_a;
      inv_e_q    <= inv_e;
      loop_d_q   <= loop_d;
      shift_a_q  <= shift_a_neg;
      shift_e_q  <= shift_e_neg;
      shift_ce_q <= shift_ce;
    end
    if (state_q == ST_CONST1) begin
      coef_ce_q <= coef_ce;
      loop_g_q  <= loop_g;
    end
  end

  // LOOP LENGTH
  // L = Z / gcd(d, Z), by a binary gcd and a restoring division, one step a cycle
  reg  [   Z_W-1:0] gcd_a_q;
  reg  [   Z_W-1:0] gcd_b_q;
  reg  [STEP_W-1:0] gcd_twos_q;
  reg  [   Z_W-1:0] div_rem_q;
  reg  [   Z_W-1:0] loop_l_q;
  reg  [STEP_W-1:0] step_q;

  wire              gcd_equal = (gcd_a_q == gcd_b_q);
  wire [   Z_W-1:0] gcd_value = gcd_a_q << gcd_twos_q;
  wire [   Z_W-1:0] gcd_a_minus = gcd_a_q - gcd_b_q;
  wire [   Z_W-1:0] gcd_b_minus = gcd_b_q - gcd_a_q;
  wire [     Z_W:0] div_trial = {div_rem_q, z_q[step_q]};
  wire              div_fits = (div_trial >= {1'b0, gcd_a_q});
  wire [   Z_W-1:0] div_left = div_fits ? div_trial[Z_W-1:0] - gcd_a_q : div_trial[Z_W-1:0];

  // G^L AND SCALE
  reg  [ SYM_W-1:0] pow_q;
  wire [ SYM_W-1:0] pow_square;
  wire [ SYM_W-1:0] pow_times_g;
  wire [ SYM_W-1:0] pow_next = loop_l_q[step_q] ? pow_times_g : pow_square;
  wire [ SYM_W-1:0] scale_inv;
  wire [ SYM_W-1:0] coef_a_full;

  bgn_gf_mul u_mul_square (
      .gf_a(pow_q),
      .gf_b(pow_q),
      .gf_p(pow_square)
  );

  bgn_gf_mul u_mul_step (
      .gf_a(pow_square),
      .gf_b(loop_g_q),
      .gf_p(pow_times_g)
  );

  bgn_gf_inv u_inv_scale (
      .gf_a  (pow_q ^ 6'd1),
      .gf_inv(scale_inv)
  );

  bgn_gf_mul u_mul_scale (
      .gf_a(inv_a_q),
      .gf_b(scale_inv),
      .gf_p(coef_a_full)
  );

  wire full_form = full_q;

  // SEQUENCE
  reg  rd_sent_q;
  reg  info_sent_q;
  wire rd_fire = disp_rd_valid && disp_rd_ready;
  wire info_fire = disp_info_valid && disp_info_ready;
  wire job_fire = disp_job_valid && fe_job_ready;

  // A job killed before the read engine takes its request has issued no read, so it is
  // dropped and leaves only its completion record
  wire job_drop = (state_q != ST_IDLE) && (state_q != ST_DROP) && !rd_sent_q && tag_killed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      rd_sent_q    <= 1'b0;
      info_sent_q  <= 1'b0;
      step_q       <= {STEP_W{1'b0}};
      tag_killed_q <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (job_start) begin
            state_q <= ST_DESC0;
          end
        end
        ST_DESC0:  state_q <= ST_DESC1;
        ST_DESC1:  state_q <= ST_DESC2;
        ST_DESC2:  state_q <= ST_COUNT;
        ST_COUNT:  state_q <= ST_CONST0;
        ST_CONST0: state_q <= ST_CONST1;
        ST_CONST1: state_q <= ST_GCD;
        ST_GCD: begin
          if (loop_d_q == {Z_W{1'b0}}) begin
            state_q <= ST_POW;
            step_q  <= {STEP_W{1'b1}};
          end else if (gcd_equal) begin
            state_q <= ST_DIV;
            step_q  <= {STEP_W{1'b1}};
          end
        end
        ST_DIV: begin
          step_q <= step_q - 1'b1;
          if (step_q == {STEP_W{1'b0}}) begin
            state_q <= ST_POW;
            step_q  <= {STEP_W{1'b1}};
          end
        end
        ST_POW: begin
          step_q <= step_q - 1'b1;
          if (step_q == {STEP_W{1'b0}}) begin
            state_q <= ST_SCALE;
          end
        end
        ST_SCALE:  state_q <= ST_DONE;
        ST_DONE: begin
          if (job_fire) begin
            state_q <= ST_IDLE;
          end
        end
        ST_DROP: begin
          if (info_fire) begin
            state_q <= ST_IDLE;
          end
        end
        default:   state_q <= ST_IDLE;
      endcase

      if (job_drop) begin
        state_q <= ST_DROP;
      end

      // The kill mark is registered so that the read request is not combinational from the
      // command unit. A job taken in starts unkilled, since the queue takes no killed job.
      tag_killed_q <= !job_start && cmd_kill_mask[tag_q];

      if (job_start) begin
        rd_sent_q <= 1'b0;
      end else if (rd_fire) begin
        rd_sent_q <= 1'b1;
      end

      if (job_start) begin
        info_sent_q <= 1'b0;
      end else if (info_fire) begin
        info_sent_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    case (state_q)
      ST_CONST1: begin
        gcd_a_q    <= loop_d_q;
        gcd_b_q    <= z_q;
        gcd_twos_q <= {STEP_W{1'b0}};
      end
      ST_GCD: begin
        if (loop_d_q == {Z_W{1'b0}}) begin
          loop_l_q <= 8'd1;
          pow_q    <= 6'd1;
        end else if (gcd_equal) begin
          gcd_a_q   <= gcd_value;
          div_rem_q <= {Z_W{1'b0}};
        end else if (!gcd_a_q[0] && !gcd_b_q[0]) begin
          gcd_a_q    <= gcd_a_q >> 1;
          gcd_b_q    <= gcd_b_q >> 1;
          gcd_twos_q <= gcd_twos_q + 1'b1;
        end else if (!gcd_a_q[0]) begin
          gcd_a_q <= gcd_a_q >> 1;
        end else if (!gcd_b_q[0]) begin
          gcd_b_q <= gcd_b_q >> 1;
        end else if (gcd_a_q > gcd_b_q) begin
          gcd_a_q <= gcd_a_minus >> 1;
        end else begin
          gcd_b_q <= gcd_b_minus >> 1;
        end
      end
      ST_DIV: begin
        div_rem_q        <= div_left;
        loop_l_q[step_q] <= div_fits;
        pow_q            <= 6'd1;
      end
      ST_POW: begin
        pow_q <= pow_next;
      end
      ST_SCALE: begin
        coef_a_q <= full_form ? coef_a_full : inv_a_q;
      end
      default: ;
    endcase
  end

  // OUTPUTS
  assign disp_rd_valid = (state_q >= ST_CONST0) && (state_q <= ST_DONE) && !rd_sent_q && !tag_killed_q;
  assign disp_rd_addr = addr_q;
  assign disp_rd_beats = read_beats_q;

  // Jobs killed in the queue write their record straight from it. A started job writes its frame
  // record only after its read request, once it can no longer be dropped.
  wire status_timeout = (state_q == ST_IDLE) ? in_timeout : tag_timeout;
  assign disp_info_valid       = (state_q == ST_IDLE) ? (enc_job_valid && in_killed) :
      (state_q == ST_DROP) || ((state_q == ST_DONE) && rd_sent_q && !info_sent_q);
  assign disp_info_frame = (state_q != ST_IDLE) && (state_q != ST_DROP);
  assign disp_info_tag = (state_q == ST_IDLE) ? in_tag : tag_q;
  assign disp_info_status = status_timeout ? BGN_ST_TIMEOUT : BGN_ST_ABORTED;
  assign disp_info_data_beats = full_beats_q;
  assign disp_info_frame_beats = frame_beats_q;

  assign disp_job_valid = (state_q == ST_DONE) && rd_sent_q && info_sent_q;
  assign disp_job_tag = tag_q;
  assign disp_job_code = code_q;
  assign disp_job_z = z_q;
  assign disp_job_nb = nb_q;
  assign disp_job_read_beats = read_beats_q;
  assign disp_job_crc_pos = crc_pos_q;
  assign disp_job_extra = (data_beats_q != read_beats_q);
  assign disp_job_data_beats = data_beats_q;
  assign disp_job_tail_bits = tail_bits_q;

  assign disp_full = full_form;
  assign disp_coef_a = coef_a_q;
  assign disp_shift_a = shift_a_q;
  assign disp_coef_b = coef_b_raw;
  assign disp_shift_b = shift_b_raw;
  assign disp_coef_e = inv_e_q;
  assign disp_shift_e = shift_e_q;
  assign disp_coef_ce = coef_ce_q;
  assign disp_shift_ce = shift_ce_q;
  assign disp_loop_g = loop_g_q;
  assign disp_loop_d = loop_d_q;
  assign disp_loop_l = loop_l_q;

endmodule
