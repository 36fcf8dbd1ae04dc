// Backward ring slot: a backward ECN, a merge ECN and the output compaction.
module bgn_cnu_bwd_slot #(
    parameter integer FWD_SLOTS = 16
) (
    clk,
    rst_n,
    bwd_flush,
    bwd_arm,
    bwd_arm_kind,
    bwd_arm_hit,
    bwd_arm_src,
    bwd_msg_data,
    bwd_ram_data,
    bwd_row_data,
    bwd_p_msg,
    bwd_rows,
    bwd_row_rd_en,
    bwd_row_rd_idx,
    bwd_row_rd_src,
    bwd_carry,
    bwd_v2c,
    bwd_done,
    bwd_done_c2v
);

  `include "bgn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire bwd_flush;
  input wire bwd_arm;
  input wire [1:0] bwd_arm_kind;
  input wire bwd_arm_hit;
  input wire [FWD_SLOTS-1:0] bwd_arm_src;
  input wire [BGN_MSG_W-1:0] bwd_msg_data;
  input wire [BGN_MSG_W-1:0] bwd_ram_data;
  input wire [BGN_MSG_W-1:0] bwd_row_data;
  input wire [BGN_MSG_W-1:0] bwd_p_msg;
  output wire [BGN_MSG_W-1:0] bwd_rows;
  output wire bwd_row_rd_en;
  output wire [BGN_NM_W-1:0] bwd_row_rd_idx;
  output wire [FWD_SLOTS-1:0] bwd_row_rd_src;
  output wire bwd_carry;
  output wire [BGN_MSG_W-1:0] bwd_v2c;
  output wire bwd_done;
  output wire [BGN_MSG_W-1:0] bwd_done_c2v;

  localparam integer ENT_W = BGN_ENTRY_MSG_W;
  localparam integer SYM_W = BGN_GF_BITS;
  localparam integer SYMS = 1 << SYM_W;
  localparam integer PH_W = BGN_NM_W + 1;

  localparam [1:0] KIND_MID = 2'd0;  // 0 < k < dc-1
  localparam [1:0] KIND_SEED = 2'd1;  // k = dc-1, first out
  localparam [1:0] KIND_TAIL = 2'd2;  // k = 0, last out

  localparam [1:0] MODE_ECN = 2'd0;
  localparam [1:0] MODE_PASS_P = 2'd1;
  localparam [1:0] MODE_PASS_Q = 2'd2;

  localparam integer MERGE_LAST = BGN_MERGE_STEPS - 1;

  // OPERAND LOAD
  // F(k-1) comes either from the forward RAM, read at the arm and captured
  // whole in phase 1, or from the rows of the forward slot that is still
  // producing it, entry e captured in phase e. Entry 0 of the slot path is
  // staged for a cycle so that Q is never written while the previous merge
  // in this slot still runs its last step.
  reg                  bwd_ld_active_q;
  reg  [     PH_W-1:0] bwd_ld_ph_q;
  reg  [          1:0] bwd_kind_q;
  reg                  bwd_hit_q;
  reg  [FWD_SLOTS-1:0] bwd_src_q;
  reg  [    ENT_W-1:0] bwd_stage0_q;
  reg  [BGN_MSG_W-1:0] bwd_q_msg_q;  // v2c of this edge
  reg  [BGN_MSG_W-1:0] mrg_q_msg_q;  // forward message F(k-1)

  wire                 ld_start = bwd_ld_active_q && (bwd_ld_ph_q == {{(PH_W - 1) {1'b0}}, 1'b1});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bwd_ld_active_q <= 1'b0;
      bwd_ld_ph_q     <= {PH_W{1'b0}};
      bwd_kind_q      <= KIND_MID;
      bwd_hit_q       <= 1'b0;
    end else if (bwd_flush) begin
      bwd_ld_active_q <= 1'b0;
    end else if (bwd_arm) begin
      bwd_ld_active_q <= 1'b1;
      bwd_ld_ph_q     <= {{(PH_W - 1) {1'b0}}, 1'b1};
      bwd_kind_q      <= bwd_arm_kind;
      bwd_hit_q       <= bwd_arm_hit;
    end else if (bwd_ld_active_q) begin
      bwd_ld_active_q <= (bwd_ld_ph_q != BGN_NM[PH_W-1:0]);
      bwd_ld_ph_q     <= bwd_ld_ph_q + {{(PH_W - 1) {1'b0}}, 1'b1};
    end
  end

  always @(posedge clk) begin
    if (bwd_arm) begin
      bwd_src_q    <= bwd_arm_src;
      bwd_stage0_q <= bwd_row_data[0+:ENT_W];
    end
    if (ld_start) begin
      bwd_q_msg_q <= bwd_msg_data;
    end
  end

  genvar e;
  generate
    for (e = 0; e < BGN_NM; e = e + 1) begin : g_mrg_q
      localparam integer PH_ROW = (e == 0) ? 1 : e;
      wire [ENT_W-1:0] row_ent = (e == 0) ? bwd_stage0_q : bwd_row_data[e*ENT_W+:ENT_W];

      always @(posedge clk) begin
        if (bwd_ld_active_q && bwd_hit_q && bwd_ld_ph_q == PH_ROW[PH_W-1:0]) begin
          mrg_q_msg_q[e*ENT_W+:ENT_W] <= row_ent;
        end else if (ld_start && !bwd_hit_q) begin
          mrg_q_msg_q[e*ENT_W+:ENT_W] <= bwd_ram_data[e*ENT_W+:ENT_W];
        end
      end
    end
  endgenerate

  assign bwd_row_rd_en = bwd_arm ? (bwd_arm_hit && bwd_arm_kind != KIND_TAIL) :
                         (bwd_ld_active_q && bwd_hit_q && !bwd_ld_ph_q[PH_W-1] &&
                          bwd_kind_q != KIND_TAIL);
  assign bwd_row_rd_idx = bwd_arm ? {BGN_NM_W{1'b0}} : bwd_ld_ph_q[BGN_NM_W-1:0];
  assign bwd_row_rd_src = bwd_arm ? bwd_arm_src : bwd_src_q;

  // BACKWARD ECN
  wire                      bwd_ent_valid;
  wire [        BGN_NM_W:0] bwd_step;
  wire [         ENT_W-1:0] bwd_ent;
  wire [ENT_W+BGN_NM_W+4:0] bwd_out_unused;

  bgn_cnu_ecn #(
      .STEPS(BGN_NM)
  ) u_bwd_ecn (
      .clk          (clk),
      .rst_n        (rst_n),
      .ecn_flush    (bwd_flush),
      .ecn_start    (ld_start && bwd_kind_q != KIND_TAIL),
      .ecn_mode     ((bwd_kind_q == KIND_SEED) ? MODE_PASS_Q : MODE_ECN),
      .ecn_p_msg    (bwd_p_msg),
      .ecn_q_msg    (bwd_q_msg_q),
      .ecn_busy     (bwd_out_unused[0]),
      .ecn_step     (bwd_step),
      .ecn_ent_valid(bwd_ent_valid),
      .ecn_ent      (bwd_ent),
      .ecn_out_busy (bwd_out_unused[1]),
      .ecn_out_last (bwd_out_unused[2]),
      .ecn_out_valid(bwd_out_unused[3]),
      .ecn_out_step (bwd_out_unused[BGN_NM_W+4:4]),
      .ecn_out_ent  (bwd_out_unused[ENT_W+BGN_NM_W+4:BGN_NM_W+5])
  );

  reg [BGN_MSG_W-1:0] bwd_rows_q;
  integer i;

  always @(posedge clk) begin
    for (i = 0; i < BGN_NM; i = i + 1) begin
      if (bwd_ent_valid && bwd_step == i[BGN_NM_W:0]) begin
        bwd_rows_q[i*ENT_W+:ENT_W] <= bwd_ent;
      end
    end
  end

  // MERGE ECN
  reg [1:0] mrg_mode;
  always @(*) begin
    case (bwd_kind_q)
      KIND_SEED: mrg_mode = MODE_PASS_Q;
      KIND_TAIL: mrg_mode = MODE_PASS_P;
      default:   mrg_mode = MODE_ECN;
    endcase
  end

  wire              mrg_busy;
  wire [BGN_NM_W:0] mrg_step;
  wire              mrg_out_busy;
  wire              mrg_out_last;
  wire              mrg_out_valid;
  wire [BGN_NM_W:0] mrg_out_step;
  wire [ ENT_W-1:0] mrg_out_ent;
  wire [   ENT_W:0] mrg_ent_unused;

  bgn_cnu_ecn #(
      .STEPS(BGN_MERGE_STEPS)
  ) u_mrg_ecn (
      .clk          (clk),
      .rst_n        (rst_n),
      .ecn_flush    (bwd_flush),
      .ecn_start    (ld_start),
      .ecn_mode     (mrg_mode),
      .ecn_p_msg    (bwd_p_msg),
      .ecn_q_msg    (mrg_q_msg_q),
      .ecn_busy     (mrg_busy),
      .ecn_step     (mrg_step),
      .ecn_ent_valid(mrg_ent_unused[ENT_W]),
      .ecn_ent      (mrg_ent_unused[ENT_W-1:0]),
      .ecn_out_busy (mrg_out_busy),
      .ecn_out_last (mrg_out_last),
      .ecn_out_valid(mrg_out_valid),
      .ecn_out_step (mrg_out_step),
      .ecn_out_ent  (mrg_out_ent)
  );

  // COMPACTION
  // The merge entries are compacted one step behind the ECN. Entries past the
  // last kept one always hold the last kept symbol at the saturated cost.
  reg [SYMS-1:0] cmp_seen_q;
  reg [BGN_NM_W:0] cmp_count_q;
  reg [BGN_MSG_W-1:0] cmp_rows_q;

  wire cmp_fresh = (mrg_out_step == {(BGN_NM_W + 1) {1'b0}});
  wire [SYMS-1:0] cmp_seen = cmp_fresh ? {SYMS{1'b0}} : cmp_seen_q;
  wire [BGN_NM_W:0] cmp_count = cmp_fresh ? {(BGN_NM_W + 1) {1'b0}} : cmp_count_q;
  wire [SYM_W-1:0] cmp_sym = mrg_out_ent[SYM_W-1:0];
  wire cmp_keep = mrg_out_busy && mrg_out_valid && !cmp_seen[cmp_sym] && !cmp_count[BGN_NM_W];
  reg [BGN_MSG_W-1:0] cmp_rows_next;
  integer j;

  always @(*) begin
    cmp_rows_next = cmp_rows_q;
    for (j = 0; j < BGN_NM; j = j + 1) begin
      if (cmp_keep && cmp_count == j[BGN_NM_W:0]) begin
        cmp_rows_next[j*ENT_W+:ENT_W] = mrg_out_ent;
      end else if (cmp_keep && cmp_count < j[BGN_NM_W:0]) begin
        cmp_rows_next[j*ENT_W+:ENT_W] = {BGN_COST_MAX[BGN_COST_W-1:0], cmp_sym};
      end
    end
  end

  // The mask and count restart at entry 0 of every merge, so they need no
  // reset.
  always @(posedge clk) begin
    if (mrg_out_busy) begin
      cmp_seen_q  <= cmp_keep ? (cmp_seen | ({{(SYMS - 1) {1'b0}}, 1'b1} << cmp_sym)) : cmp_seen;
      cmp_count_q <= cmp_count + {{BGN_NM_W{1'b0}}, cmp_keep};
    end
  end

  always @(posedge clk) begin
    if (cmp_keep) begin
      cmp_rows_q <= cmp_rows_next;
    end
  end

  assign bwd_rows     = bwd_rows_q;
  assign bwd_carry    = mrg_busy && (mrg_step == MERGE_LAST[BGN_NM_W:0]);
  assign bwd_v2c      = bwd_q_msg_q;
  assign bwd_done     = mrg_out_busy && mrg_out_last;
  assign bwd_done_c2v = cmp_rows_next;

endmodule
