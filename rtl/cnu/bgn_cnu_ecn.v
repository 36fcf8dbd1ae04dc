// Bubble-check elementary check node that emits one sorted entry a step.
`include "bgn_size.vh"
module bgn_cnu_ecn #(
    parameter integer STEPS = 16  // at most twice the message length
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             ecn_flush,
    input  wire                             ecn_start,
    input  wire [                      1:0] ecn_mode,
    input  wire [      `BGN_SIZE_MSG_W-1:0] ecn_p_msg,
    input  wire [      `BGN_SIZE_MSG_W-1:0] ecn_q_msg,
    output wire                             ecn_busy,
    output wire [         `BGN_SIZE_NM_W:0] ecn_step,
    output wire                             ecn_ent_valid,
    output wire [`BGN_SIZE_ENTRY_MSG_W-1:0] ecn_ent,
    output wire                             ecn_out_busy,
    output wire                             ecn_out_last,
    output wire                             ecn_out_valid,
    output wire [         `BGN_SIZE_NM_W:0] ecn_out_step,
    output wire [`BGN_SIZE_ENTRY_MSG_W-1:0] ecn_out_ent
);

  `include "bgn_defs.vh"

  localparam integer ENT_W = BGN_ENTRY_MSG_W;
  localparam integer SYM_W = BGN_GF_BITS;
  localparam integer COST_W = BGN_COST_W;
  localparam integer POS_W = BGN_NM_W + 1;  // BGN_NM marks a spent bubble
  localparam integer STEP_W = BGN_NM_W + 1;
  localparam integer STEP_LAST = STEPS - 1;

  localparam [1:0] MODE_ECN = 2'd0;
  localparam [1:0] MODE_PASS_P = 2'd1;
  localparam [1:0] MODE_PASS_Q = 2'd2;

  // OPERATION STATE
  reg ecn_busy_q;
  reg [STEP_W-1:0] ecn_step_q;
  reg [1:0] ecn_mode_q;
  reg [POS_W-1:0] ecn_b0_q;  // column of bubble 0, row 0
  reg [POS_W-1:0] ecn_b1_q;  // column of bubble 1, row 1
  reg [POS_W-1:0] ecn_a2_q;  // row of bubble 2, column 0
  reg [POS_W-1:0] ecn_a3_q;  // row of bubble 3, column 1

  // REGISTERED OUTPUT
  reg ecn_out_busy_q;
  reg ecn_out_last_q;
  reg ecn_out_valid_q;
  reg [STEP_W-1:0] ecn_out_step_q;
  reg [ENT_W-1:0] ecn_out_ent_q;

  // OPERAND ENTRIES
  wire [ENT_W-1:0] p_row0 = ecn_p_msg[0+:ENT_W];
  wire [ENT_W-1:0] p_row1 = ecn_p_msg[ENT_W+:ENT_W];
  wire [ENT_W-1:0] p_row2 = ecn_p_msg[ecn_a2_q[BGN_NM_W-1:0]*ENT_W+:ENT_W];
  wire [ENT_W-1:0] p_row3 = ecn_p_msg[ecn_a3_q[BGN_NM_W-1:0]*ENT_W+:ENT_W];
  wire [ENT_W-1:0] q_col0 = ecn_q_msg[ecn_b0_q[BGN_NM_W-1:0]*ENT_W+:ENT_W];
  wire [ENT_W-1:0] q_col1 = ecn_q_msg[ecn_b1_q[BGN_NM_W-1:0]*ENT_W+:ENT_W];
  wire [ENT_W-1:0] q_col2 = ecn_q_msg[0+:ENT_W];
  wire [ENT_W-1:0] q_col3 = ecn_q_msg[ENT_W+:ENT_W];

  // CANDIDATE COSTS
  wire [COST_W:0] sum0 = {1'b0, p_row0[ENT_W-1:SYM_W]} + {1'b0, q_col0[ENT_W-1:SYM_W]};
  wire [COST_W:0] sum1 = {1'b0, p_row1[ENT_W-1:SYM_W]} + {1'b0, q_col1[ENT_W-1:SYM_W]};
  wire [COST_W:0] sum2 = {1'b0, p_row2[ENT_W-1:SYM_W]} + {1'b0, q_col2[ENT_W-1:SYM_W]};
  wire [COST_W:0] sum3 = {1'b0, p_row3[ENT_W-1:SYM_W]} + {1'b0, q_col3[ENT_W-1:SYM_W]};
  wire [COST_W-1:0] cost0 = sum0[COST_W] ? BGN_COST_MAX[COST_W-1:0] : sum0[COST_W-1:0];
  wire [COST_W-1:0] cost1 = sum1[COST_W] ? BGN_COST_MAX[COST_W-1:0] : sum1[COST_W-1:0];
  wire [COST_W-1:0] cost2 = sum2[COST_W] ? BGN_COST_MAX[COST_W-1:0] : sum2[COST_W-1:0];
  wire [COST_W-1:0] cost3 = sum3[COST_W] ? BGN_COST_MAX[COST_W-1:0] : sum3[COST_W-1:0];

  // Step t reads no operand entry beyond index t. Bubble 1 cannot win step 0
  // and bubbles 2 and 3 cannot win steps 0 and 1, so they are masked there
  // because the rows they point at have not been produced yet.
  wire step_ge1 = (ecn_step_q != {STEP_W{1'b0}});
  wire step_ge2 = (ecn_step_q[STEP_W-1:1] != {(STEP_W - 1) {1'b0}});
  wire live0 = !ecn_b0_q[POS_W-1];
  wire live1 = !ecn_b1_q[POS_W-1] && step_ge1;
  wire live2 = !ecn_a2_q[POS_W-1] && step_ge2;
  wire live3 = !ecn_a3_q[POS_W-1] && step_ge2;

  // SELECTION
  wire le01 = (cost0 <= cost1);
  wire le02 = (cost0 <= cost2);
  wire le03 = (cost0 <= cost3);
  wire le12 = (cost1 <= cost2);
  wire le13 = (cost1 <= cost3);
  wire le23 = (cost2 <= cost3);
  wire sel0 = live0 && (!live1 || le01) && (!live2 || le02) && (!live3 || le03);
  wire sel1 = live1 && (!live0 || !le01) && (!live2 || le12) && (!live3 || le13);
  wire sel2 = live2 && (!live0 || !le02) && (!live1 || !le12) && (!live3 || le23);
  wire sel3 = live3 && (!live0 || !le03) && (!live1 || !le13) && (!live2 || !le23);

  wire [ENT_W-1:0] cand0 = {cost0, p_row0[SYM_W-1:0] ^ q_col0[SYM_W-1:0]};
  wire [ENT_W-1:0] cand1 = {cost1, p_row1[SYM_W-1:0] ^ q_col1[SYM_W-1:0]};
  wire [ENT_W-1:0] cand2 = {cost2, p_row2[SYM_W-1:0] ^ q_col2[SYM_W-1:0]};
  wire [ENT_W-1:0] cand3 = {cost3, p_row3[SYM_W-1:0] ^ q_col3[SYM_W-1:0]};
  wire [ENT_W-1:0] bubble_ent = ({ENT_W{sel0}} & cand0) | ({ENT_W{sel1}} & cand1) |
                                ({ENT_W{sel2}} & cand2) | ({ENT_W{sel3}} & cand3);

  // PASS MODES
  wire pass_in_range = !ecn_step_q[STEP_W-1];
  wire [ENT_W-1:0] pass_p_ent = ecn_p_msg[ecn_step_q[BGN_NM_W-1:0]*ENT_W+:ENT_W];
  wire [ENT_W-1:0] pass_q_ent = ecn_q_msg[ecn_step_q[BGN_NM_W-1:0]*ENT_W+:ENT_W];

  wire mode_ecn = (ecn_mode_q == MODE_ECN);
  wire ent_valid = ecn_busy_q && (mode_ecn || pass_in_range);
  reg [ENT_W-1:0] ent;
  always @(*) begin
    case (ecn_mode_q)
      MODE_PASS_P: ent = pass_p_ent;
      MODE_PASS_Q: ent = pass_q_ent;
      default:     ent = bubble_ent;
    endcase
  end

  wire step_last = (ecn_step_q == STEP_LAST[STEP_W-1:0]);

  // STEP AND BUBBLE ADVANCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecn_busy_q <= 1'b0;
      ecn_step_q <= {STEP_W{1'b0}};
      ecn_mode_q <= MODE_ECN;
      ecn_b0_q   <= {POS_W{1'b0}};
      ecn_b1_q   <= {POS_W{1'b0}};
      ecn_a2_q   <= {POS_W{1'b0}};
      ecn_a3_q   <= {POS_W{1'b0}};
    end else if (ecn_flush) begin
      ecn_busy_q <= 1'b0;
    end else if (ecn_start) begin
      ecn_busy_q <= 1'b1;
      ecn_step_q <= {STEP_W{1'b0}};
      ecn_mode_q <= ecn_mode;
      ecn_b0_q   <= {POS_W{1'b0}};
      ecn_b1_q   <= {POS_W{1'b0}};
      ecn_a2_q   <= {{(POS_W - 2) {1'b0}}, 2'd2};
      ecn_a3_q   <= {{(POS_W - 2) {1'b0}}, 2'd2};
    end else if (ecn_busy_q) begin
      ecn_busy_q <= !step_last;
      ecn_step_q <= ecn_step_q + {{(STEP_W - 1) {1'b0}}, 1'b1};
      if (mode_ecn) begin
        if (sel0) ecn_b0_q <= ecn_b0_q + {{(POS_W - 1) {1'b0}}, 1'b1};
        if (sel1) ecn_b1_q <= ecn_b1_q + {{(POS_W - 1) {1'b0}}, 1'b1};
        if (sel2) ecn_a2_q <= ecn_a2_q + {{(POS_W - 1) {1'b0}}, 1'b1};
        if (sel3) ecn_a3_q <= ecn_a3_q + {{(POS_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // OUTPUT REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecn_out_busy_q  <= 1'b0;
      ecn_out_last_q  <= 1'b0;
      ecn_out_valid_q <= 1'b0;
      ecn_out_step_q  <= {STEP_W{1'b0}};
    end else if (ecn_flush) begin
      ecn_out_busy_q  <= 1'b0;
      ecn_out_last_q  <= 1'b0;
      ecn_out_valid_q <= 1'b0;
    end else begin
      ecn_out_busy_q  <= ecn_busy_q;
      ecn_out_last_q  <= ecn_busy_q && step_last;
      ecn_out_valid_q <= ent_valid;
      ecn_out_step_q  <= ecn_step_q;
    end
  end

  always @(posedge clk) begin
    if (ent_valid) begin
      ecn_out_ent_q <= ent;
    end
  end

  assign ecn_busy      = ecn_busy_q;
  assign ecn_step      = ecn_step_q;
  assign ecn_ent_valid = ent_valid;
  assign ecn_ent       = ent;
  assign ecn_out_busy  = ecn_out_busy_q;
  assign ecn_out_last  = ecn_out_last_q;
  assign ecn_out_valid = ecn_out_valid_q;
  assign ecn_out_step  = ecn_out_step_q;
  assign ecn_out_ent   = ecn_out_ent_q;

endmodule
