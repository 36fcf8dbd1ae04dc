// Parity solve of one codeword from its data syndromes, by rotate, scale and add steps.
`include "bgn_size.vh"

module bgn_enc_solve (
    input  wire                          clk,
    input  wire                          rst_n,
    // syndromes and constants from the front end
    input  wire                          fe_solve_start,
    input  wire [`BGN_SIZE_COL_BITS-1:0] fe_syn0,
    input  wire [`BGN_SIZE_COL_BITS-1:0] fe_syn1,
    input  wire [     `BGN_SIZE_Z_W-1:0] fe_solve_z,
    input  wire [   `BGN_SIZE_TAG_W-1:0] fe_solve_tag,
    input  wire                          fe_solve_err,
    input  wire [   `BGN_SIZE_ENC_W-1:0] fe_solve_tail,
    input  wire [                   7:0] fe_solve_tail_bits,
    input  wire                          cfg_full,
    input  wire [ `BGN_SIZE_GF_BITS-1:0] cfg_coef_a,
    input  wire [     `BGN_SIZE_Z_W-1:0] cfg_shift_a,
    input  wire [ `BGN_SIZE_GF_BITS-1:0] cfg_coef_b,
    input  wire [     `BGN_SIZE_Z_W-1:0] cfg_shift_b,
    input  wire [ `BGN_SIZE_GF_BITS-1:0] cfg_coef_e,
    input  wire [     `BGN_SIZE_Z_W-1:0] cfg_shift_e,
    input  wire [ `BGN_SIZE_GF_BITS-1:0] cfg_coef_ce,
    input  wire [     `BGN_SIZE_Z_W-1:0] cfg_shift_ce,
    input  wire [ `BGN_SIZE_GF_BITS-1:0] cfg_loop_g,
    input  wire [     `BGN_SIZE_Z_W-1:0] cfg_loop_d,
    input  wire [     `BGN_SIZE_Z_W-1:0] cfg_loop_l,
    output wire                          solve_idle,
    // parity to the packer
    output wire                          solve_valid,
    input  wire                          pack_ready,
    output wire [`BGN_SIZE_COL_BITS-1:0] solve_p0,
    output wire [`BGN_SIZE_COL_BITS-1:0] solve_p1,
    output wire [     `BGN_SIZE_Z_W-1:0] solve_z,
    output wire [   `BGN_SIZE_TAG_W-1:0] solve_tag,
    output wire                          solve_err,
    output wire [   `BGN_SIZE_ENC_W-1:0] solve_tail,
    output wire [                   7:0] solve_tail_bits
);

  `include "bgn_defs.vh"

  localparam integer SYM_W = BGN_GF_BITS;
  localparam integer COL_W = BGN_COL_BITS;
  localparam integer Z_W = BGN_Z_W;
  localparam integer BIT_W = 3;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_V = 3'd1;  // v = E^-1 t1
  localparam [2:0] ST_P0_STAIR = 3'd2;  // p0 = A^-1 t0
  localparam [2:0] ST_SUM = 3'd3;  // w = t0 + B v
  localparam [2:0] ST_U = 3'd4;  // u = (1 + g^L)^-1 A^-1 w
  localparam [2:0] ST_LOOP = 3'd5;  // doubling of the sum over k of g^k R^(kd) u
  localparam [2:0] ST_P1 = 3'd6;  // p1 = v + E^-1 C p0
  localparam [2:0] ST_DONE = 3'd7;

  // Operand and destination selects
  localparam [1:0] X_T0 = 2'd0;
  localparam [1:0] X_T1 = 2'd1;
  localparam [1:0] X_V = 2'd2;
  localparam [1:0] X_W = 2'd3;
  localparam [2:0] B_ZERO = 3'd0;
  localparam [2:0] B_T0 = 3'd1;
  localparam [2:0] B_V = 3'd2;
  localparam [2:0] B_U = 3'd3;
  localparam [2:0] B_W = 3'd4;
  localparam [1:0] D_V = 2'd0;
  localparam [1:0] D_W = 2'd1;
  localparam [1:0] D_UW = 2'd2;  // u, also the start of the sum
  localparam [1:0] D_P1 = 2'd3;  // written over t1, which is dead by then

  reg     [          2:0] state_q;
  reg                     phase_q;  // 0: issue, 1: wait for the result
  reg                     add_q;  // loop: the add step of the current bit is next
  reg     [    BIT_W-1:0] bit_q;

  // JOB CONTEXT
  reg     [    COL_W-1:0] t0_q;
  reg     [    COL_W-1:0] t1_q;
  reg     [    COL_W-1:0] v_q;
  reg     [    COL_W-1:0] u_q;
  reg     [    COL_W-1:0] w_q;
  reg     [      Z_W-1:0] z_q;
  reg     [BGN_TAG_W-1:0] tag_q;
  reg                     err_q;
  reg     [BGN_ENC_W-1:0] tail_q;
  reg     [          7:0] tail_bits_q;
  reg                     full_q;
  reg     [    SYM_W-1:0] coef_a_q;
  reg     [      Z_W-1:0] shift_a_q;
  reg     [    SYM_W-1:0] coef_b_q;
  reg     [      Z_W-1:0] shift_b_q;
  reg     [    SYM_W-1:0] coef_e_q;
  reg     [      Z_W-1:0] shift_e_q;
  reg     [    SYM_W-1:0] coef_ce_q;
  reg     [      Z_W-1:0] shift_ce_q;
  reg     [    SYM_W-1:0] loop_g_q;
  reg     [      Z_W-1:0] loop_d_q;
  reg     [      Z_W-1:0] loop_l_q;

  // Loop power g^m and rotation m d mod Z of the current partial sum
  reg     [    SYM_W-1:0] power_q;
  reg     [      Z_W-1:0] offset_q;

  // Highest set bit of L; the loop runs over the bits below it
  reg     [    BIT_W-1:0] l_top;
  integer                 top_index;
  always @(*) begin
    l_top = {BIT_W{1'b0}};
    for (top_index = 1; top_index < Z_W; top_index = top_index + 1) begin
      if (loop_l_q[top_index]) begin
        l_top = top_index[BIT_W-1:0];
      end
    end
  end

  // STEP SELECT
  reg [      1:0] op_x;
  reg [      2:0] op_base;
  reg [      1:0] op_dest;
  reg [SYM_W-1:0] op_coef;
  reg [  Z_W-1:0] op_shift;

  always @(*) begin
    op_x     = X_T1;
    op_base  = B_ZERO;
    op_dest  = D_V;
    op_coef  = coef_e_q;
    op_shift = shift_e_q;
    case (state_q)
      ST_P0_STAIR: begin
        op_x     = X_T0;
        op_dest  = D_W;
        op_coef  = coef_a_q;
        op_shift = shift_a_q;
      end
      ST_SUM: begin
        op_x     = X_V;
        op_base  = B_T0;
        op_dest  = D_W;
        op_coef  = coef_b_q;
        op_shift = shift_b_q;
      end
      ST_U: begin
        op_x     = X_W;
        op_dest  = D_UW;
        op_coef  = coef_a_q;
        op_shift = shift_a_q;
      end
      ST_LOOP: begin
        op_x     = X_W;
        op_base  = add_q ? B_U : B_W;
        op_dest  = D_W;
        op_coef  = add_q ? loop_g_q : power_q;
        op_shift = add_q ? loop_d_q : offset_q;
      end
      ST_P1: begin
        op_x     = X_W;
        op_base  = B_V;
        op_dest  = D_P1;
        op_coef  = coef_ce_q;
        op_shift = shift_ce_q;
      end
      default: ;
    endcase
  end

  wire op_issue = (state_q != ST_IDLE) && (state_q != ST_DONE) && !phase_q;

  // ROTATE STAGE
  reg [COL_W-1:0] op_in;
  always @(*) begin
    case (op_x)
      X_T0:    op_in = t0_q;
      X_T1:    op_in = t1_q;
      X_V:     op_in = v_q;
      default: op_in = w_q;
    endcase
  end

  wire [COL_W-1:0] rotated;
  reg  [COL_W-1:0] rot_q;
  reg  [SYM_W-1:0] coef_s1_q;
  reg  [      2:0] base_s1_q;
  reg  [      1:0] dest_s1_q;
  reg              valid_s1_q;

  bgn_rot_col #(
      .LANES(BGN_Z_MAX)
  ) u_rot (
      .rot_in   (op_in),
      .rot_z    (z_q),
      .rot_shift(op_shift),
      .rot_out  (rotated)
  );

  always @(posedge clk) begin
    rot_q     <= rotated;
    coef_s1_q <= op_coef;
    base_s1_q <= op_base;
    dest_s1_q <= op_dest;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= op_issue;
    end
  end

  // SCALE AND ADD STAGE
  wire [COL_W-1:0] scaled;
  reg  [COL_W-1:0] op_base_col;

  bgn_gf_mul_col #(
      .LANES(BGN_Z_MAX)
  ) u_scale (
      .gf_col_in (rot_q),
      .gf_coef   (coef_s1_q),
      .gf_col_out(scaled)
  );

  always @(*) begin
    case (base_s1_q)
      B_T0:    op_base_col = t0_q;
      B_V:     op_base_col = v_q;
      B_U:     op_base_col = u_q;
      B_W:     op_base_col = w_q;
      default: op_base_col = {COL_W{1'b0}};
    endcase
  end

  wire [COL_W-1:0] op_result = op_base_col ^ scaled;

  always @(posedge clk) begin
    if (fe_solve_start) begin
      t0_q <= fe_syn0;
      t1_q <= fe_syn1;
    end else if (valid_s1_q && dest_s1_q == D_P1) begin
      t1_q <= op_result;
    end
    if (valid_s1_q && dest_s1_q == D_V) begin
      v_q <= op_result;
    end
    if (valid_s1_q && dest_s1_q == D_UW) begin
      u_q <= op_result;
    end
    if (valid_s1_q && dest_s1_q != D_V && dest_s1_q != D_P1) begin
      w_q <= op_result;
    end
  end

  // CONTEXT CAPTURE
  always @(posedge clk) begin
    if (fe_solve_start) begin
      z_q         <= fe_solve_z;
      tag_q       <= fe_solve_tag;
      err_q       <= fe_solve_err;
      tail_q      <= fe_solve_tail;
      tail_bits_q <= fe_solve_tail_bits;
      full_q      <= cfg_full;
      coef_a_q    <= cfg_coef_a;
      shift_a_q   <= cfg_shift_a;
      coef_b_q    <= cfg_coef_b;
      shift_b_q   <= cfg_shift_b;
      coef_e_q    <= cfg_coef_e;
      shift_e_q   <= cfg_shift_e;
      coef_ce_q   <= cfg_coef_ce;
      shift_ce_q  <= cfg_shift_ce;
      loop_g_q    <= cfg_loop_g;
      loop_d_q    <= cfg_loop_d;
      loop_l_q    <= cfg_loop_l;
    end
  end

  // LOOP SCALARS
  wire [SYM_W-1:0] power_square;
  wire [SYM_W-1:0] power_step;

  bgn_gf_mul u_mul_square (
      .gf_a(power_q),
      .gf_b(power_q),
      .gf_p(power_square)
  );

  bgn_gf_mul u_mul_step (
      .gf_a(power_q),
      .gf_b(loop_g_q),
      .gf_p(power_step)
  );

  wire [Z_W:0] offset_double = {offset_q, 1'b0};
  wire [Z_W:0] offset_plus = {1'b0, offset_q} + {1'b0, loop_d_q};
  wire [Z_W:0] offset_raw = add_q ? offset_plus : offset_double;
  wire [Z_W-1:0] offset_next = (offset_raw >= {1'b0, z_q}) ? offset_raw[Z_W-1:0] - z_q :
      offset_raw[Z_W-1:0];

  always @(posedge clk) begin
    if (state_q == ST_U) begin
      power_q  <= loop_g_q;
      offset_q <= loop_d_q;
    end else if (state_q == ST_LOOP && op_issue) begin
      power_q  <= add_q ? power_step : power_square;
      offset_q <= offset_next;
    end
  end

  // SEQUENCE
  wire step_done = phase_q;
  wire loop_last_bit = (bit_q == {BIT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      phase_q <= 1'b0;
      add_q   <= 1'b0;
      bit_q   <= {BIT_W{1'b0}};
    end else begin
      if (op_issue) begin
        phase_q <= 1'b1;
      end else if (step_done) begin
        phase_q <= 1'b0;
      end

      case (state_q)
        ST_IDLE: begin
          if (fe_solve_start) begin
            state_q <= ST_V;
          end
        end
        ST_V: begin
          if (step_done) begin
            state_q <= full_q ? ST_SUM : ST_P0_STAIR;
          end
        end
        ST_P0_STAIR: begin
          if (step_done) begin
            state_q <= ST_P1;
          end
        end
        ST_SUM: begin
          if (step_done) begin
            state_q <= ST_U;
          end
        end
        ST_U: begin
          if (step_done) begin
            add_q   <= 1'b0;
            bit_q   <= l_top - 1'b1;
            state_q <= (l_top == {BIT_W{1'b0}}) ? ST_P1 : ST_LOOP;
          end
        end
        ST_LOOP: begin
          if (step_done) begin
            if (!add_q && loop_l_q[bit_q]) begin
              add_q <= 1'b1;
            end else begin
              add_q <= 1'b0;
              bit_q <= bit_q - 1'b1;
              if (loop_last_bit) begin
                state_q <= ST_P1;
              end
            end
          end
        end
        ST_P1: begin
          if (step_done) begin
            state_q <= ST_DONE;
          end
        end
        ST_DONE: begin
          if (pack_ready) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign solve_idle      = (state_q == ST_IDLE);
  assign solve_valid     = (state_q == ST_DONE);
  assign solve_p0        = w_q;
  assign solve_p1        = t1_q;
  assign solve_z         = z_q;
  assign solve_tag       = tag_q;
  assign solve_err       = err_q;
  assign solve_tail      = tail_q;
  assign solve_tail_bits = tail_bits_q;

endmodule
