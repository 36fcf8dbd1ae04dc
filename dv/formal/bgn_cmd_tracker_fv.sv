// Formal wrapper of the tag tracker with its parser, engine and completion-queue neighbours.
module bgn_cmd_tracker_fv (
    input wire        clk,
    input wire        rst_n,
    input wire        prs_alloc_valid,
    input wire [ 4:0] prs_alloc_tag,
    input wire [ 2:0] prs_alloc_code,
    input wire        prs_abort_valid,
    input wire [ 4:0] prs_abort_tag,
    input wire        reg_abort_valid,
    input wire [ 4:0] reg_abort_tag,
    input wire [31:0] reg_cycle_limit,
    input wire        prs_cpl_commit,
    input wire [ 4:0] prs_cpl_commit_tag,
    input wire        dma_cpl_valid,
    input wire        cpq_dma_commit,
    input wire [ 4:0] cpq_dma_commit_tag,
    input wire        enc_cpl_valid,
    input wire        cpq_enc_commit,
    input wire [ 4:0] cpq_enc_commit_tag,
    input wire [ 3:0] cpq_enc_commit_status,
    input wire        cpq_free_valid,
    input wire [ 4:0] cpq_free_tag
);

  localparam integer TAGS = 32;
  localparam [3:0] ST_ABORTED = 4'd6;
  localparam [3:0] ST_TIMEOUT = 4'd7;

  wire [TAGS-1:0] trk_active;
  wire [TAGS-1:0] trk_kill_mask;
  wire [TAGS-1:0] trk_kill_timeout;
  wire [     7:0] trk_code_busy;
  wire [     5:0] trk_active_count;
  wire [     1:0] trk_ignored_aborts;

  bgn_cmd_tracker u_tracker (
      .clk                  (clk),
      .rst_n                (rst_n),
      .prs_alloc_valid      (prs_alloc_valid),
      .prs_alloc_tag        (prs_alloc_tag),
      .prs_alloc_code       (prs_alloc_code),
      .prs_abort_valid      (prs_abort_valid),
      .prs_abort_tag        (prs_abort_tag),
      .reg_abort_valid      (reg_abort_valid),
      .reg_abort_tag        (reg_abort_tag),
      .reg_cycle_limit      (reg_cycle_limit),
      .prs_cpl_commit       (prs_cpl_commit),
      .prs_cpl_commit_tag   (prs_cpl_commit_tag),
      .dma_cpl_valid        (dma_cpl_valid),
      .cpq_dma_commit       (cpq_dma_commit),
      .cpq_dma_commit_tag   (cpq_dma_commit_tag),
      .enc_cpl_valid        (enc_cpl_valid),
      .cpq_enc_commit       (cpq_enc_commit),
      .cpq_enc_commit_tag   (cpq_enc_commit_tag),
      .cpq_enc_commit_status(cpq_enc_commit_status),
      .cpq_free_valid       (cpq_free_valid),
      .cpq_free_tag         (cpq_free_tag),
      .trk_active           (trk_active),
      .trk_kill_mask        (trk_kill_mask),
      .trk_kill_timeout     (trk_kill_timeout),
      .trk_code_busy        (trk_code_busy),
      .trk_active_count     (trk_active_count),
      .trk_ignored_aborts   (trk_ignored_aborts)
  );

  // RESET
  wire fv_past_q;  // the previous cycle was out of reset

  bgn_fv_reset u_fv_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .fv_past_q(fv_past_q)
  );

  // ONE-HOT EVENTS
  wire [TAGS-1:0] fv_alloc = {{(TAGS - 1) {1'b0}}, prs_alloc_valid} << prs_alloc_tag;
  wire [TAGS-1:0] fv_prs_commit = {{(TAGS - 1) {1'b0}}, prs_cpl_commit} << prs_cpl_commit_tag;
  wire [TAGS-1:0] fv_dma_commit = {{(TAGS - 1) {1'b0}}, cpq_dma_commit} << cpq_dma_commit_tag;
  wire [TAGS-1:0] fv_enc_commit = {{(TAGS - 1) {1'b0}}, cpq_enc_commit} << cpq_enc_commit_tag;
  wire [TAGS-1:0] fv_dma_offer = {{(TAGS - 1) {1'b0}}, dma_cpl_valid} << cpq_dma_commit_tag;
  wire [TAGS-1:0] fv_enc_offer = {{(TAGS - 1) {1'b0}}, enc_cpl_valid} << cpq_enc_commit_tag;
  wire [TAGS-1:0] fv_free = {{(TAGS - 1) {1'b0}}, cpq_free_valid} << cpq_free_tag;
  wire [TAGS-1:0] fv_abort = ({{(TAGS - 1) {1'b0}}, prs_abort_valid} << prs_abort_tag)
      | ({{(TAGS - 1) {1'b0}}, reg_abort_valid} << reg_abort_tag);

  // SHADOW PER TAG
  // Two counters a tag, each three bits wide so that a second accept or commit cannot wrap
  // back into a legal value before the check sees it.
  wire [TAGS-1:0] fv_owed;  // accepted, completion not yet committed
  wire [TAGS-1:0] fv_queued;  // committed, not yet sent on the port
  wire [TAGS-1:0] fv_shadow_ok;
  wire [TAGS-1:0] fv_code_ok;
  wire [8*TAGS-1:0] fv_code_hit;  // active tags by code

  genvar tag;
  generate
    for (tag = 0; tag < TAGS; tag = tag + 1) begin : g_tag
      reg [2:0] open_q;  // accepts less completions on the port
      reg [2:0] done_q;  // commits less completions on the port
      reg [2:0] code_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          open_q <= 3'd0;
          done_q <= 3'd0;
          code_q <= 3'd0;
        end else begin
          open_q <= open_q + {2'd0, fv_alloc[tag]} - {2'd0, fv_free[tag]};
          done_q <= done_q + {2'd0, fv_prs_commit[tag]} + {2'd0, fv_dma_commit[tag]}
              + {2'd0, fv_enc_commit[tag]} - {2'd0, fv_free[tag]};
          if (fv_alloc[tag]) code_q <= prs_alloc_code;
        end
      end

      assign fv_owed[tag] = (open_q != done_q);
      assign fv_queued[tag] = (done_q != 3'd0);
      assign fv_shadow_ok[tag] = (open_q <= 3'd1) && (done_q <= open_q)
          && (trk_active[tag] == (open_q != 3'd0));
      assign fv_code_ok[tag] = !trk_active[tag] || (u_tracker.trk_code_q[tag] == code_q);

      genvar code;
      for (code = 0; code < 8; code = code + 1) begin : g_code
        assign fv_code_hit[code*TAGS+tag] = trk_active[tag] && (code_q == code);
      end
    end
  endgenerate

  // NEIGHBOUR ASSUMPTIONS
  // The bound checker of bgn_cmd asserts each of these in every top-level test.
  reg            fv_dma_wait_q;
  reg            fv_enc_wait_q;
  reg [     4:0] fv_dma_tag_q;
  reg [     4:0] fv_enc_tag_q;
  reg [     3:0] fv_enc_status_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_dma_wait_q   <= 1'b0;
      fv_enc_wait_q   <= 1'b0;
      fv_dma_tag_q    <= 5'd0;
      fv_enc_tag_q    <= 5'd0;
      fv_enc_status_q <= 4'd0;
    end else begin
      fv_dma_wait_q   <= dma_cpl_valid && !cpq_dma_commit;
      fv_enc_wait_q   <= enc_cpl_valid && !cpq_enc_commit;
      fv_dma_tag_q    <= cpq_dma_commit_tag;
      fv_enc_tag_q    <= cpq_enc_commit_tag;
      fv_enc_status_q <= cpq_enc_commit_status;
    end
  end

  always @(*) begin
    if (rst_n) begin
      // parser: a header whose tag is active is a duplicate (a_alloc_free_tag)
      if (prs_alloc_valid) assume (!trk_active[prs_alloc_tag]);

      // parser: it completes the header it accepts or the frame it owes (a_prs_commit_once)
      if (prs_cpl_commit) assume (fv_alloc[prs_cpl_commit_tag] || fv_owed[prs_cpl_commit_tag]);
      if (prs_cpl_commit && prs_alloc_valid) assume (prs_cpl_commit_tag == prs_alloc_tag);
      assume ((fv_prs_commit & (fv_dma_offer | fv_enc_offer)) == {TAGS{1'b0}});

      // output path and encoder: they offer only jobs they hold (a_offer_owed)
      assume (((fv_dma_offer | fv_enc_offer) & ~fv_owed) == {TAGS{1'b0}});
      assume ((fv_dma_offer & fv_enc_offer) == {TAGS{1'b0}});

      // completion queue: one engine commit a cycle, taken from a valid offer (a_one_push)
      if (cpq_dma_commit) assume (dma_cpl_valid);
      if (cpq_enc_commit) assume (enc_cpl_valid);
      assume (!(cpq_dma_commit && cpq_enc_commit));

      // stream rule: an offer holds until taken (a_dma_cpl_hold, a_enc_cpl_hold)
      if (fv_dma_wait_q) assume (dma_cpl_valid && cpq_dma_commit_tag == fv_dma_tag_q);
      if (fv_enc_wait_q) begin
        assume (enc_cpl_valid && cpq_enc_commit_tag == fv_enc_tag_q);
        assume (cpq_enc_commit_status == fv_enc_status_q);
      end

      // completion queue: it sends only committed completions (a_cpl_only_queued)
      if (cpq_free_valid) assume (fv_queued[cpq_free_tag]);
    end
  end

  // SETTLED TAGS AND IGNORED ABORTS
  // Every abort either raises a kill mark that no timeout raised or is counted as ignored, so
  // the count of a cycle is the aborts and unhonoured encoder kills of the cycle before, less
  // the marks that aborts raised.
  wire [TAGS-1:0] fv_settled = fv_prs_commit | fv_dma_commit | fv_enc_commit | fv_dma_offer
      | fv_enc_offer;
  wire [TAGS-1:0] fv_open = fv_owed & ~fv_settled;
  wire fv_enc_lost = cpq_enc_commit && trk_kill_mask[cpq_enc_commit_tag]
      && cpq_enc_commit_status != ST_ABORTED && cpq_enc_commit_status != ST_TIMEOUT;
  wire [2:0] fv_aborts = {2'd0, prs_abort_valid} + {2'd0, reg_abort_valid} + {2'd0, fv_enc_lost};
  wire [2:0] fv_marked_aborts = {2'd0, prs_abort_valid && trk_kill_mask[prs_abort_tag]}
      + {2'd0, reg_abort_valid && trk_kill_mask[reg_abort_tag]};
  reg [2:0] fv_aborts_q;
  reg [2:0] fv_marked_aborts_q;
  reg [1:0] fv_ignored_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_aborts_q        <= 3'd0;
      fv_marked_aborts_q <= 3'd0;
      fv_ignored_q       <= 2'd0;
    end else begin
      fv_aborts_q        <= fv_aborts;
      fv_marked_aborts_q <= fv_marked_aborts;
      fv_ignored_q       <= trk_ignored_aborts;
    end
  end

  // PREVIOUS CYCLE
  reg [TAGS-1:0] fv_kill_q;
  reg [TAGS-1:0] fv_timeout_q;
  reg [TAGS-1:0] fv_open_q;
  reg [TAGS-1:0] fv_marked_q;
  reg [TAGS-1:0] fv_free_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_kill_q    <= {TAGS{1'b0}};
      fv_timeout_q <= {TAGS{1'b0}};
      fv_open_q    <= {TAGS{1'b0}};
      fv_marked_q  <= {TAGS{1'b0}};
      fv_free_q    <= {TAGS{1'b0}};
    end else begin
      fv_kill_q    <= trk_kill_mask;
      fv_timeout_q <= trk_kill_timeout;
      fv_open_q    <= fv_open;
      fv_marked_q  <= fv_abort & fv_open;
      fv_free_q    <= fv_free;
    end
  end

  // EXPECTED SUMMARIES
  reg [7:0] fv_code_busy;
  reg [5:0] fv_active_count;
  reg [2:0] fv_abort_kills;  // kill marks raised by an abort in the cycle before

  integer index;

  always @(*) begin
    fv_active_count = 6'd0;
    fv_abort_kills  = 3'd0;
    for (index = 0; index < TAGS; index = index + 1) begin
      fv_active_count = fv_active_count + {5'd0, trk_active[index]};
      fv_abort_kills = fv_abort_kills
          + {2'd0, trk_kill_mask[index] && !fv_kill_q[index] && !trk_kill_timeout[index]};
    end
    for (index = 0; index < 8; index = index + 1) begin
      fv_code_busy[index] = (fv_code_hit[index*TAGS+:TAGS] != {TAGS{1'b0}})
          || (prs_alloc_valid && prs_alloc_code == index);
    end
  end

  // PROPERTIES
  always @(*) begin
    if (rst_n) begin
      a_alloc_free_tag : assert (!prs_alloc_valid || !(fv_owed[prs_alloc_tag] || fv_queued[prs_alloc_tag]));
      a_active_is_owed_or_queued : assert (fv_shadow_ok == {TAGS{1'b1}});
      a_cpl_only_queued : assert (!cpq_free_valid || trk_active[cpq_free_tag]);
      a_kill_only_active : assert ((trk_kill_mask & ~trk_active) == {TAGS{1'b0}});
      a_timeout_is_kill : assert ((trk_kill_timeout & ~trk_kill_mask) == {TAGS{1'b0}});
      a_active_count : assert (trk_active_count == fv_active_count);
      a_code_busy : assert (trk_code_busy == fv_code_busy);

      // induction strengthening: the tracker's own copies of the shadow
      a_queued_matches : assert (u_tracker.trk_queued_q == fv_queued);
      a_code_matches : assert (fv_code_ok == {TAGS{1'b1}});
    end

    if (rst_n && fv_past_q) begin
      a_kill_rises_owed : assert ((trk_kill_mask & ~fv_kill_q & ~fv_open_q) == {TAGS{1'b0}});
      a_abort_marks : assert ((fv_marked_q & ~trk_kill_mask) == {TAGS{1'b0}});
      a_kill_held : assert ((fv_kill_q & ~fv_free_q & ~trk_kill_mask) == {TAGS{1'b0}});
      a_kill_kind_held : assert ((fv_kill_q & ~fv_free_q & (trk_kill_timeout ^ fv_timeout_q))
          == {TAGS{1'b0}});
      a_ignored_count : assert ({1'b0, trk_ignored_aborts} + fv_abort_kills == fv_aborts_q);
      a_marked_abort_ignored : assert ({1'b0, trk_ignored_aborts} >= fv_marked_aborts_q);
    end
  end

  // REACHABILITY
  always @(*) begin
    if (rst_n && fv_past_q) begin
      c_header_only : cover (prs_alloc_valid && prs_cpl_commit);
      c_tag_reused : cover (prs_alloc_valid && fv_free_q[prs_alloc_tag]);
      c_abort_then_sent : cover (cpq_free_valid && trk_kill_mask[cpq_free_tag]);
      c_abort_settled : cover (reg_abort_valid && fv_open_q[reg_abort_tag] && fv_settled[reg_abort_tag]);
      c_three_ignored : cover (trk_ignored_aborts == 2'd3 && fv_ignored_q == 2'd3);
      c_marked_abort : cover (prs_abort_valid && fv_open[prs_abort_tag] && trk_kill_mask[prs_abort_tag]);
      c_aborts_meet : cover (prs_abort_valid && reg_abort_valid && prs_abort_tag == reg_abort_tag
          && fv_open[prs_abort_tag] && !trk_kill_mask[prs_abort_tag]);
      c_encoder_lost : cover (fv_enc_lost);
      c_timeout_then_sent : cover (cpq_free_valid && trk_kill_timeout[cpq_free_tag]);
      c_four_events : cover (prs_alloc_valid && prs_cpl_commit && cpq_dma_commit && cpq_free_valid
          && reg_abort_valid);
    end
  end

endmodule
