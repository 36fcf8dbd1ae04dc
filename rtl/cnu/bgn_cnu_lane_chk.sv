// Framing, order, latency and message assertions for one check-node lane.
module bgn_cnu_lane_chk #(
    parameter integer NM           = 16,
    parameter integer ENT_W        = 13,
    parameter integer SYM_W        = 6,
    parameter integer COST_MAX     = 127,
    parameter integer FWD_SLOTS    = 16,
    parameter integer BWD_SLOTS    = 20,
    parameter integer STORE_DEPTH  = 128,
    parameter integer ADDR_W       = 7,
    parameter integer QUEUE_DEPTH  = 32,
    parameter integer QUEUE_ADDR_W = 5,
    parameter integer OUT_DELAY    = 23
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  cnu_flush,
    input wire                  cnu_in_valid,
    input wire                  cnu_in_first,
    input wire                  cnu_in_last,
    input wire [  NM*ENT_W-1:0] cnu_in_msg,
    input wire                  cnu_out_valid,
    input wire                  cnu_out_first,
    input wire                  cnu_out_last,
    input wire [  NM*ENT_W-1:0] cnu_out_c2v,
    input wire [  NM*ENT_W-1:0] cnu_out_v2c,
    input wire                  seq_arm,
    input wire [    ADDR_W-1:0] seq_arm_addr,
    input wire [    ADDR_W-1:0] cnu_in_addr_q,
    input wire [QUEUE_ADDR_W:0] seq_count_unused,
    input wire [ BWD_SLOTS-1:0] bwd_done,
    input wire [ BWD_SLOTS-1:0] bwd_carry,
    input wire [           1:0] seq_arm_kind,
    input wire [ FWD_SLOTS-1:0] fwd_hit,
    input wire [ FWD_SLOTS-1:0] fwd_busy,
    input wire [ FWD_SLOTS-1:0] fwd_done,
    input wire [ OUT_DELAY-1:0] cnu_dl_valid_q
);

  localparam integer MSG_W = NM * ENT_W;
  localparam integer COST_W = ENT_W - SYM_W;
  localparam integer DEGREE_MAX = 36;
  localparam integer LATENCY_MAX = OUT_DELAY + 1;

  // The step counters hold twice the message length, and a backward slot must finish
  // loading its forward message before it is armed again. The check runs at time 0 so
  // that a build with a mismatched merge length fails its first test.
  if (BWD_SLOTS > 2 * NM || BWD_SLOTS < NM + 1) begin : g_merge_length
    initial
      $fatal(
          1,
          "merge length %0d outside %0d to %0d for a message length of %0d",
          BWD_SLOTS,
          NM + 1,
          2 * NM,
          NM
      );
  end

  function automatic logic sorted_msg(input logic [MSG_W-1:0] msg);
    sorted_msg = (msg[SYM_W+:COST_W] == '0);
    for (int i = 1; i < NM; i++) begin
      if (msg[i*ENT_W+SYM_W+:COST_W] < msg[(i-1)*ENT_W+SYM_W+:COST_W]) sorted_msg = 1'b0;
    end
  endfunction

  // A symbol may repeat in a compacted message only as the saturated fill
  function automatic logic compacted_msg(input logic [MSG_W-1:0] msg);
    compacted_msg = 1'b1;
    for (int i = 1; i < NM; i++) begin
      for (int j = 0; j < i; j++) begin
        if (msg[i*ENT_W+:SYM_W] == msg[j*ENT_W+:SYM_W] &&
            msg[i*ENT_W+SYM_W+:COST_W] != COST_MAX[COST_W-1:0])
          compacted_msg = 1'b0;
      end
    end
  endfunction

  // SHADOW OF THE FRAMING
  // Expected outputs are kept in rings: the v2c of every edge in output
  // order, and the latest cycle of every check's first output.
  localparam integer RING = 256;
  localparam integer DUE_RING = 64;

  logic in_inside_q;
  int in_count_q;
  logic [MSG_W-1:0] in_msgs_q[0:DEGREE_MAX-1];
  logic [MSG_W+1:0] out_mem_q[0:RING-1];  // {first, last, v2c}
  int out_wr_q;
  int out_rd_q;
  int due_mem_q[0:DUE_RING-1];
  int due_wr_q;
  int due_rd_q;
  int cycle_q;
  logic out_inside_q;

  wire in_fire = cnu_in_valid && !cnu_flush;
  wire exp_any = (out_wr_q != out_rd_q);
  wire [MSG_W+1:0] exp_head = out_mem_q[out_rd_q%RING];
  wire due_any = (due_wr_q != due_rd_q);
  wire [31:0] due_cycle = due_mem_q[due_rd_q%DUE_RING];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_inside_q  <= 1'b0;
      in_count_q   <= 0;
      out_wr_q     <= 0;
      out_rd_q     <= 0;
      due_wr_q     <= 0;
      due_rd_q     <= 0;
      cycle_q      <= 0;
      out_inside_q <= 1'b0;
    end else if (cnu_flush) begin
      in_inside_q  <= 1'b0;
      in_count_q   <= 0;
      out_wr_q     <= 0;
      out_rd_q     <= 0;
      due_wr_q     <= 0;
      due_rd_q     <= 0;
      cycle_q      <= cycle_q + 1;
      out_inside_q <= 1'b0;
    end else begin
      cycle_q <= cycle_q + 1;
      if (in_fire) begin
        in_inside_q <= !cnu_in_last;
        in_count_q  <= cnu_in_last ? 0 : in_count_q + 1;
        if (!cnu_in_last && in_count_q < DEGREE_MAX) in_msgs_q[in_count_q] <= cnu_in_msg;
        if (cnu_in_last) begin
          out_mem_q[out_wr_q%RING] <= {1'b1, in_count_q == 0, cnu_in_msg};
          for (int k = 0; k < DEGREE_MAX; k++) begin
            if (k < in_count_q) begin
              out_mem_q[(out_wr_q+1+k)%RING] <= {
                1'b0, k == in_count_q - 1, in_msgs_q[in_count_q-1-k]
              };
            end
          end
          out_wr_q <= out_wr_q + in_count_q + 1;
          due_mem_q[due_wr_q%DUE_RING] <= cycle_q + LATENCY_MAX;
          due_wr_q <= due_wr_q + 1;
        end
      end
      if (cnu_out_valid && exp_any) begin
        out_rd_q <= out_rd_q + 1;
        if (cnu_out_first && due_any) due_rd_q <= due_rd_q + 1;
        out_inside_q <= !cnu_out_last;
      end
    end
  end

  // INPUT
  a_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cnu_flush, cnu_in_valid}
  ) && (!cnu_in_valid || !$isunknown(
      {cnu_in_first, cnu_in_last}
  )));

  a_in_first_outside :
  assert property (@(posedge clk) disable iff (!rst_n || cnu_flush)
    cnu_in_valid && cnu_in_first |-> !in_inside_q);

  a_in_rest_inside :
  assert property (@(posedge clk) disable iff (!rst_n || cnu_flush)
    cnu_in_valid && !cnu_in_first |-> in_inside_q);

  a_in_degree_min :
  assert property (@(posedge clk) disable iff (!rst_n || cnu_flush)
    cnu_in_valid && cnu_in_first |-> !cnu_in_last);

  a_in_degree_max :
  assert property (@(posedge clk) disable iff (!rst_n || cnu_flush)
    cnu_in_valid && !cnu_in_last |-> in_count_q < DEGREE_MAX - 1);

  a_in_sorted :
  assert property (@(posedge clk) disable iff (!rst_n || cnu_flush) cnu_in_valid |-> sorted_msg(
      cnu_in_msg
  ));

  // OUTPUT ORDER AND FRAMING
  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      cnu_out_valid
  ) && (!cnu_out_valid || !$isunknown(
      {cnu_out_first, cnu_out_last}
  )));

  a_out_expected :
  assert property (@(posedge clk) disable iff (!rst_n || cnu_flush) cnu_out_valid |-> exp_any);

  a_out_v2c_order :
  assert property (@(posedge clk) disable iff (!rst_n || cnu_flush)
    cnu_out_valid && exp_any |->
      {cnu_out_first, cnu_out_last, cnu_out_v2c} == exp_head);

  a_out_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n || cnu_flush) out_inside_q |-> cnu_out_valid);

  // From LATENCY_MAX cycles after a check's last input, the output is never idle
  // until that check's first output has left.
  a_out_latency :
  assert property (@(posedge clk) disable iff (!rst_n || cnu_flush)
    due_any && cycle_q >= int'(due_cycle) |-> cnu_out_valid);

  // OUTPUT MESSAGES
  a_out_sorted :
  assert property (@(posedge clk) disable iff (!rst_n || cnu_flush) cnu_out_valid |-> !$isunknown(
      cnu_out_c2v
  ) && sorted_msg(
      cnu_out_c2v
  ));

  a_out_compacted :
  assert property (@(posedge clk) disable iff (!rst_n || cnu_flush) cnu_out_valid |-> compacted_msg(
      cnu_out_c2v
  ));

  // INTERNAL
  a_done_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bwd_done) && $onehot0(bwd_carry));

  // A slot ends its merge exactly one cycle before its framed output
  a_done_framed :
  assert property (@(posedge clk) disable iff (!rst_n || cnu_flush)
    (|bwd_done) == cnu_dl_valid_q[OUT_DELAY-2] && (|bwd_carry) == cnu_dl_valid_q[OUT_DELAY-3]);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_count_unused <= QUEUE_DEPTH[QUEUE_ADDR_W:0]);

  // An input may take an edge address only once the old edge there has been
  // armed (message store) and the merge of the edge after it has been armed
  // (forward store).
  logic [STORE_DEPTH-1:0] live_msg_q;
  logic [STORE_DEPTH-1:0] live_fwd_q;
  wire  [     ADDR_W-1:0] arm_fwd_addr = seq_arm_addr - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_msg_q <= '0;
      live_fwd_q <= '0;
    end else if (cnu_flush) begin
      live_msg_q <= '0;
      live_fwd_q <= '0;
    end else begin
      if (seq_arm) begin
        live_msg_q[seq_arm_addr] <= 1'b0;
        if (seq_arm_kind != 2'd2) live_fwd_q[arm_fwd_addr] <= 1'b0;
      end
      if (in_fire) begin
        live_msg_q[cnu_in_addr_q] <= 1'b1;
        if (!cnu_in_last) live_fwd_q[cnu_in_addr_q] <= 1'b1;
      end
    end
  end

  a_store_free :
  assert property (@(posedge clk) disable iff (!rst_n || cnu_flush)
    cnu_in_valid |-> !live_msg_q[cnu_in_addr_q] && !live_fwd_q[cnu_in_addr_q]);

  a_hit_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) seq_arm |-> $onehot0(fwd_hit));

  // COVERAGE
  // Where the merge of an edge finds F(k-1): in a running forward slot, in a
  // slot that ended in the previous cycle, or in the forward store
  c_fwd_running :
  cover property (@(posedge clk) disable iff (!rst_n || cnu_flush)
    seq_arm && seq_arm_kind != 2'd2 && |(fwd_hit & fwd_busy));

  c_fwd_just_done :
  cover property (@(posedge clk) disable iff (!rst_n || cnu_flush)
    seq_arm && seq_arm_kind != 2'd2 && |(fwd_hit & fwd_done & ~fwd_busy));

  c_fwd_store :
  cover property (@(posedge clk) disable iff (!rst_n || cnu_flush)
    seq_arm && seq_arm_kind != 2'd2 && fwd_hit == '0);

  c_seed_from_store :
  cover property (@(posedge clk) disable iff (!rst_n || cnu_flush)
    seq_arm && seq_arm_kind == 2'd1 && fwd_hit == '0);

  c_held_back :
  cover property (@(posedge clk) disable iff (!rst_n || cnu_flush)
    due_any && cycle_q >= int'(due_cycle) && cnu_out_valid && !cnu_out_first);

endmodule

bind bgn_cnu_lane bgn_cnu_lane_chk #(
    .NM          (BGN_NM),
    .ENT_W       (ENT_W),
    .SYM_W       (BGN_GF_BITS),
    .COST_MAX    (BGN_COST_MAX),
    .FWD_SLOTS   (FWD_SLOTS),
    .BWD_SLOTS   (BWD_SLOTS),
    .STORE_DEPTH (STORE_DEPTH),
    .ADDR_W      (ADDR_W),
    .QUEUE_DEPTH (QUEUE_DEPTH),
    .QUEUE_ADDR_W(QUEUE_ADDR_W),
    .OUT_DELAY   (OUT_DELAY)
) u_bgn_cnu_lane_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cnu_flush       (cnu_flush),
    .cnu_in_valid    (cnu_in_valid),
    .cnu_in_first    (cnu_in_first),
    .cnu_in_last     (cnu_in_last),
    .cnu_in_msg      (cnu_in_msg),
    .cnu_out_valid   (cnu_out_valid),
    .cnu_out_first   (cnu_out_first),
    .cnu_out_last    (cnu_out_last),
    .cnu_out_c2v     (cnu_out_c2v),
    .cnu_out_v2c     (cnu_out_v2c),
    .seq_arm         (seq_arm),
    .seq_arm_addr    (seq_arm_addr),
    .cnu_in_addr_q   (cnu_in_addr_q),
    .seq_count_unused(seq_count_unused),
    .bwd_done        (bwd_done),
    .bwd_carry       (bwd_carry),
    .seq_arm_kind    (seq_arm_kind),
    .fwd_hit         (fwd_hit),
    .fwd_busy        (fwd_busy),
    .fwd_done        (fwd_done),
    .cnu_dl_valid_q  (cnu_dl_valid_q)
);
