// EMS check-node lane: forward, backward and merge rings over one check at a time.
module bgn_cnu_lane (
    clk,
    rst_n,
    cnu_flush,
    cnu_in_valid,
    cnu_in_first,
    cnu_in_last,
    cnu_in_msg,
    cnu_out_valid,
    cnu_out_first,
    cnu_out_last,
    cnu_out_c2v,
    cnu_out_v2c
);
  /*verilator hier_block*/

  `include "bgn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire cnu_flush;
  input wire cnu_in_valid;
  input wire cnu_in_first;
  input wire cnu_in_last;
  input wire [BGN_MSG_W-1:0] cnu_in_msg;
  output wire cnu_out_valid;
  output wire cnu_out_first;
  output wire cnu_out_last;
  output wire [BGN_MSG_W-1:0] cnu_out_c2v;
  output wire [BGN_MSG_W-1:0] cnu_out_v2c;

  localparam integer FWD_SLOTS = BGN_NM;  // one slot per forward step
  localparam integer BWD_SLOTS = BGN_MERGE_STEPS;  // one slot per merge step
  localparam integer FPTR_W = BGN_NM_W;
  localparam integer BPTR_W = $clog2(BWD_SLOTS);
  localparam integer BPTR_LAST = BWD_SLOTS - 1;
  localparam integer STORE_DEPTH = 128;  // address span of the edges in flight
  localparam integer ADDR_W = 7;
  localparam integer QUEUE_DEPTH = 32;
  localparam integer QUEUE_ADDR_W = 5;
  localparam integer OUT_DELAY = BGN_MERGE_STEPS + 3;  // arm to output
  localparam integer MSG_W = BGN_MSG_W;
  localparam integer ENT_W = BGN_ENTRY_MSG_W;

  localparam [1:0] KIND_SEED = 2'd1;
  localparam [1:0] KIND_TAIL = 2'd2;

  // INPUT SIDE
  wire              in_fire = cnu_in_valid && !cnu_flush;
  reg  [ADDR_W-1:0] cnu_in_addr_q;
  reg  [FPTR_W-1:0] cnu_fptr_q;
  wire              fwd_start_any = in_fire && !cnu_in_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnu_in_addr_q <= {ADDR_W{1'b0}};
      cnu_fptr_q    <= {FPTR_W{1'b0}};
    end else if (cnu_flush) begin
      cnu_in_addr_q <= {ADDR_W{1'b0}};
      cnu_fptr_q    <= {FPTR_W{1'b0}};
    end else begin
      if (in_fire) begin
        cnu_in_addr_q <= cnu_in_addr_q + {{(ADDR_W - 1) {1'b0}}, 1'b1};
      end
      if (fwd_start_any) begin
        cnu_fptr_q <= cnu_fptr_q + {{(FPTR_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // FORWARD RING
  wire [   MSG_W*FWD_SLOTS-1:0] fwd_rows;
  wire [         FWD_SLOTS-1:0] fwd_busy;
  wire [  ADDR_W*FWD_SLOTS-1:0] fwd_cur_addr;
  wire [         FWD_SLOTS-1:0] fwd_out_valid;
  wire [BGN_NM_W*FWD_SLOTS-1:0] fwd_out_step;
  wire [  ADDR_W*FWD_SLOTS-1:0] fwd_out_addr;

  genvar f;
  generate
    for (f = 0; f < FWD_SLOTS; f = f + 1) begin : g_fwd
      localparam integer PREV = (f + FWD_SLOTS - 1) % FWD_SLOTS;
      localparam integer SLOT = f;

      bgn_cnu_fwd_slot #(
          .ADDR_W(ADDR_W)
      ) u_slot (
          .clk          (clk),
          .rst_n        (rst_n),
          .fwd_flush    (cnu_flush),
          .fwd_start    (fwd_start_any && cnu_fptr_q == SLOT[FPTR_W-1:0]),
          .fwd_pass     (cnu_in_first),
          .fwd_addr     (cnu_in_addr_q),
          .fwd_in_msg   (cnu_in_msg),
          .fwd_p_msg    (fwd_rows[PREV*MSG_W+:MSG_W]),
          .fwd_rows     (fwd_rows[f*MSG_W+:MSG_W]),
          .fwd_busy     (fwd_busy[f]),
          .fwd_cur_addr (fwd_cur_addr[f*ADDR_W+:ADDR_W]),
          .fwd_out_valid(fwd_out_valid[f]),
          .fwd_out_step (fwd_out_step[f*BGN_NM_W+:BGN_NM_W]),
          .fwd_out_addr (fwd_out_addr[f*ADDR_W+:ADDR_W])
      );
    end
  endgenerate

  // MESSAGE STORE
  wire                  seq_arm;
  wire [           1:0] seq_arm_kind;
  wire [    ADDR_W-1:0] seq_arm_addr;
  wire [    ADDR_W-1:0] seq_arm_fwd_addr;
  wire [     MSG_W-1:0] msg_rd_data;
  wire [QUEUE_ADDR_W:0] seq_count_unused;

  bgn_ram_1r1w #(
      .WIDTH (MSG_W),
      .DEPTH (STORE_DEPTH),
      .ADDR_W(ADDR_W)
  ) u_msg_store (
      .clk        (clk),
      .ram_wr_en  (in_fire),
      .ram_wr_addr(cnu_in_addr_q),
      .ram_wr_data(cnu_in_msg),
      .ram_rd_en  (seq_arm),
      .ram_rd_addr(seq_arm_addr),
      .ram_rd_data(msg_rd_data)
  );

  // SEQUENCER
  bgn_cnu_seq #(
      .ADDR_W (ADDR_W),
      .QDEPTH (QUEUE_DEPTH),
      .QADDR_W(QUEUE_ADDR_W)
  ) u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_flush       (cnu_flush),
      .seq_push        (in_fire && cnu_in_last),
      .seq_push_last   (cnu_in_addr_q),
      .seq_arm         (seq_arm),
      .seq_arm_kind    (seq_arm_kind),
      .seq_arm_addr    (seq_arm_addr),
      .seq_arm_fwd_addr(seq_arm_fwd_addr),
      .seq_queue_count (seq_count_unused)
  );

  reg [BPTR_W-1:0] cnu_bptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnu_bptr_q <= {BPTR_W{1'b0}};
    end else if (cnu_flush) begin
      cnu_bptr_q <= {BPTR_W{1'b0}};
    end else if (seq_arm) begin
      cnu_bptr_q <= (cnu_bptr_q == BPTR_LAST[BPTR_W-1:0]) ? {BPTR_W{1'b0}} :
                    cnu_bptr_q + {{(BPTR_W - 1) {1'b0}}, 1'b1};
    end
  end

  // FORWARD STORE
  // A forward message is written whole in the cycle after its last step.
  // Until then, and for that one cycle, merges take it from the slot rows.
  wire    [FWD_SLOTS-1:0] fwd_done;
  wire    [FWD_SLOTS-1:0] fwd_hit;
  reg     [    MSG_W-1:0] fwd_wr_data;
  reg     [   ADDR_W-1:0] fwd_wr_addr;
  wire    [    MSG_W-1:0] fwd_rd_data;
  integer                 w;

  genvar h;
  generate
    for (h = 0; h < FWD_SLOTS; h = h + 1) begin : g_hit
      wire [ADDR_W-1:0] out_addr = fwd_out_addr[h*ADDR_W+:ADDR_W];
      wire [ADDR_W-1:0] cur_addr = fwd_cur_addr[h*ADDR_W+:ADDR_W];
      assign fwd_done[h] = fwd_out_valid[h] && (&fwd_out_step[h*BGN_NM_W+:BGN_NM_W]);
      assign fwd_hit[h] = (fwd_busy[h] && cur_addr == seq_arm_fwd_addr) ||
                          (fwd_done[h] && out_addr == seq_arm_fwd_addr);
    end
  endgenerate

  always @(*) begin
    fwd_wr_data = {MSG_W{1'b0}};
    fwd_wr_addr = {ADDR_W{1'b0}};
    for (w = 0; w < FWD_SLOTS; w = w + 1) begin
      fwd_wr_data = fwd_wr_data | ({MSG_W{fwd_done[w]}} & fwd_rows[w*MSG_W+:MSG_W]);
      fwd_wr_addr = fwd_wr_addr | ({ADDR_W{fwd_done[w]}} & fwd_out_addr[w*ADDR_W+:ADDR_W]);
    end
  end

  wire arm_hit = |fwd_hit;

  bgn_ram_1r1w #(
      .WIDTH (MSG_W),
      .DEPTH (STORE_DEPTH),
      .ADDR_W(ADDR_W)
  ) u_fwd_store (
      .clk        (clk),
      .ram_wr_en  (|fwd_done),
      .ram_wr_addr(fwd_wr_addr),
      .ram_wr_data(fwd_wr_data),
      .ram_rd_en  (seq_arm && !arm_hit && seq_arm_kind != KIND_TAIL),
      .ram_rd_addr(seq_arm_fwd_addr),
      .ram_rd_data(fwd_rd_data)
  );

  // BACKWARD AND MERGE RING
  wire [    MSG_W*BWD_SLOTS-1:0] bwd_rows;
  wire [          BWD_SLOTS-1:0] bwd_rd_en;
  wire [ BGN_NM_W*BWD_SLOTS-1:0] bwd_rd_idx;
  wire [FWD_SLOTS*BWD_SLOTS-1:0] bwd_rd_src;
  wire [          BWD_SLOTS-1:0] bwd_carry;
  wire [    MSG_W*BWD_SLOTS-1:0] bwd_v2c;
  wire [          BWD_SLOTS-1:0] bwd_done;
  wire [    MSG_W*BWD_SLOTS-1:0] bwd_done_c2v;
  wire [              MSG_W-1:0] row_data;

  genvar b;
  generate
    for (b = 0; b < BWD_SLOTS; b = b + 1) begin : g_bwd
      localparam integer PREV = (b + BWD_SLOTS - 1) % BWD_SLOTS;
      localparam integer SLOT = b;

      bgn_cnu_bwd_slot #(
          .FWD_SLOTS(FWD_SLOTS)
      ) u_slot (
          .clk           (clk),
          .rst_n         (rst_n),
          .bwd_flush     (cnu_flush),
          .bwd_arm       (seq_arm && cnu_bptr_q == SLOT[BPTR_W-1:0]),
          .bwd_arm_kind  (seq_arm_kind),
          .bwd_arm_hit   (arm_hit),
          .bwd_arm_src   (fwd_hit),
          .bwd_msg_data  (msg_rd_data),
          .bwd_ram_data  (fwd_rd_data),
          .bwd_row_data  (row_data),
          .bwd_p_msg     (bwd_rows[PREV*MSG_W+:MSG_W]),
          .bwd_rows      (bwd_rows[b*MSG_W+:MSG_W]),
          .bwd_row_rd_en (bwd_rd_en[b]),
          .bwd_row_rd_idx(bwd_rd_idx[b*BGN_NM_W+:BGN_NM_W]),
          .bwd_row_rd_src(bwd_rd_src[b*FWD_SLOTS+:FWD_SLOTS]),
          .bwd_carry     (bwd_carry[b]),
          .bwd_v2c       (bwd_v2c[b*MSG_W+:MSG_W]),
          .bwd_done      (bwd_done[b]),
          .bwd_done_c2v  (bwd_done_c2v[b*MSG_W+:MSG_W])
      );
    end
  endgenerate

  // ROW ROUTING
  // Each merge on the slot path reads entry e of its forward slot in phase e,
  // so every entry index has at most one reader a cycle.
  genvar e;
  generate
    for (e = 0; e < BGN_NM; e = e + 1) begin : g_route
      reg     [FWD_SLOTS-1:0] src;
      reg     [    ENT_W-1:0] ent;
      integer                 r;
      integer                 j;

      always @(*) begin
        src = {FWD_SLOTS{1'b0}};
        for (r = 0; r < BWD_SLOTS; r = r + 1) begin
          if (bwd_rd_en[r] && bwd_rd_idx[r*BGN_NM_W+:BGN_NM_W] == e) begin
            src = src | bwd_rd_src[r*FWD_SLOTS+:FWD_SLOTS];
          end
        end
        ent = {ENT_W{1'b0}};
        for (j = 0; j < FWD_SLOTS; j = j + 1) begin
          ent = ent | ({ENT_W{src[j]}} & fwd_rows[j*MSG_W+e*ENT_W+:ENT_W]);
        end
      end

      assign row_data[e*ENT_W+:ENT_W] = ent;
    end
  endgenerate

  // OUTPUT
  // Framing follows the arm by a fixed delay. The data come from the slot
  // whose merge ends, one slot a cycle.
  reg     [OUT_DELAY-1:0] cnu_dl_valid_q;
  reg     [OUT_DELAY-1:0] cnu_dl_first_q;
  reg     [OUT_DELAY-1:0] cnu_dl_last_q;
  reg     [    MSG_W-1:0] cnu_carry_q;
  reg     [    MSG_W-1:0] cnu_out_c2v_q;
  reg     [    MSG_W-1:0] cnu_out_v2c_q;
  reg     [    MSG_W-1:0] carry_sel;
  reg     [    MSG_W-1:0] done_sel;
  integer                 s;

  always @(*) begin
    carry_sel = {MSG_W{1'b0}};
    done_sel  = {MSG_W{1'b0}};
    for (s = 0; s < BWD_SLOTS; s = s + 1) begin
      carry_sel = carry_sel | ({MSG_W{bwd_carry[s]}} & bwd_v2c[s*MSG_W+:MSG_W]);
      done_sel  = done_sel | ({MSG_W{bwd_done[s]}} & bwd_done_c2v[s*MSG_W+:MSG_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnu_dl_valid_q <= {OUT_DELAY{1'b0}};
      cnu_dl_first_q <= {OUT_DELAY{1'b0}};
      cnu_dl_last_q  <= {OUT_DELAY{1'b0}};
    end else if (cnu_flush) begin
      cnu_dl_valid_q <= {OUT_DELAY{1'b0}};
      cnu_dl_first_q <= {OUT_DELAY{1'b0}};
      cnu_dl_last_q  <= {OUT_DELAY{1'b0}};
    end else begin
      cnu_dl_valid_q <= {cnu_dl_valid_q[OUT_DELAY-2:0], seq_arm};
      cnu_dl_first_q <= {cnu_dl_first_q[OUT_DELAY-2:0], seq_arm && seq_arm_kind == KIND_SEED};
      cnu_dl_last_q  <= {cnu_dl_last_q[OUT_DELAY-2:0], seq_arm && seq_arm_kind == KIND_TAIL};
    end
  end

  always @(posedge clk) begin
    if (|bwd_carry) begin
      cnu_carry_q <= carry_sel;
    end
    if (|bwd_done) begin
      cnu_out_c2v_q <= done_sel;
      cnu_out_v2c_q <= cnu_carry_q;
    end
  end

  assign cnu_out_valid = cnu_dl_valid_q[OUT_DELAY-1];
  assign cnu_out_first = cnu_dl_first_q[OUT_DELAY-1];
  assign cnu_out_last  = cnu_dl_last_q[OUT_DELAY-1];
  assign cnu_out_c2v   = cnu_out_c2v_q;
  assign cnu_out_v2c   = cnu_out_v2c_q;

endmodule
