// Stream, tracker, page-pool and job-queue assertions for bgn_cmd.
`include "bgn_size.vh"

module bgn_cmd_chk (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             s_cmd_tvalid,
    input wire                             s_cmd_tready,
    input wire [      `BGN_SIZE_CMD_W-1:0] s_cmd_tdata,
    input wire                             s_cmd_tlast,
    input wire                             m_cpl_tvalid,
    input wire                             m_cpl_tready,
    input wire [      `BGN_SIZE_CPL_W-1:0] m_cpl_tdata,
    input wire                             dma_cpl_valid,
    input wire                             cmd_dma_cpl_ready,
    input wire [      `BGN_SIZE_CPL_W-1:0] dma_cpl_data,
    input wire                             enc_cpl_valid,
    input wire                             cmd_enc_cpl_ready,
    input wire [      `BGN_SIZE_CPL_W-1:0] enc_cpl_data,
    input wire                             cmd_enc_valid,
    input wire                             enc_cmd_ready,
    input wire [      `BGN_SIZE_JOB_W-1:0] cmd_enc_job,
    input wire                             prs_enc_valid,
    input wire                             enc_queue_in_ready,
    input wire [                      5:0] enc_queue_count,
    input wire                             cmd_hdd_valid,
    input wire                             hdd_cmd_ready,
    input wire [      `BGN_SIZE_JOB_W-1:0] cmd_hdd_job,
    input wire                             cmd_hdd_zero,
    input wire                             cmd_hdd_erased,
    input wire                             syn_page_valid,
    input wire [     `BGN_SIZE_PAGE_W-1:0] syn_page_idx,
    input wire                             hdd_pg_free_valid,
    input wire [     `BGN_SIZE_PAGE_W-1:0] hdd_pg_free_idx,
    input wire [       `BGN_SIZE_TAGS-1:0] cmd_kill_mask,
    input wire [       `BGN_SIZE_PAGE_W:0] cmd_free_pages,
    input wire [        `BGN_SIZE_TAG_W:0] cmd_active_tags,
    input wire [       `BGN_SIZE_TAGS-1:0] trk_active,
    input wire                             prs_alloc_valid,
    input wire [      `BGN_SIZE_TAG_W-1:0] prs_alloc_tag,
    input wire [ `BGN_SIZE_CODE_IDX_W-1:0] prs_alloc_code,
    input wire                             prs_abort_valid,
    input wire [      `BGN_SIZE_TAG_W-1:0] prs_abort_tag,
    input wire                             reg_abort_valid,
    input wire [      `BGN_SIZE_TAG_W-1:0] reg_abort_tag,
    input wire [       `BGN_SIZE_TAGS-1:0] cmd_kill_timeout,
    input wire [      `BGN_SIZE_CODES-1:0] cmd_code_busy,
    input wire [`BGN_SIZE_ABORT_IGN_W-1:0] cmd_ignored_aborts,
    input wire [       `BGN_SIZE_TAGS-1:0] trk_queued_q,
    input wire                             prs_cpl_commit,
    input wire                             prs_cpl_valid,
    input wire [      `BGN_SIZE_TAG_W-1:0] prs_cpl_commit_tag,
    input wire                             cpq_dma_commit,
    input wire                             cpq_enc_commit,
    input wire                             cpq_free_valid,
    input wire [      `BGN_SIZE_TAG_W-1:0] cpq_free_tag,
    input wire                             prs_take,
    input wire [     `BGN_SIZE_PAGE_W-1:0] pool_alloc_page,
    input wire [      `BGN_SIZE_PAGES-1:0] pool_free_q,
    input wire [      `BGN_SIZE_PAGES-1:0] pool_release,
    input wire [      `BGN_SIZE_PAGES-1:0] pool_held_q,
    input wire [      `BGN_SIZE_PAGES-1:0] pool_drop_q,
    input wire                             cmd_sch_valid,
    input wire                             sch_cmd_ready,
    input wire [     `BGN_SIZE_SJOB_W-1:0] cmd_sch_job,
    input wire [       `BGN_SIZE_TAGS-1:0] cmd_fallback_mask,
    input wire                             dma_fast_end_valid,
    input wire [      `BGN_SIZE_TAG_W-1:0] dma_fast_end_tag,
    input wire [      `BGN_SIZE_PAGES-1:0] pg_hdd_hit,
    input wire [      `BGN_SIZE_PAGES-1:0] pg_sch_hit,
    input wire [      `BGN_SIZE_PAGES-1:0] pg_dma_hit
);

  localparam integer TAGS = `BGN_SIZE_TAGS;
  localparam integer PAGES = `BGN_SIZE_PAGES;
  localparam [1:0] KIND_ENCODE = 2'd3;
  localparam [1:0] PATH_ENCODE = 2'd3;
  localparam [1:0] KIND_SOFT = 2'd1;
  localparam [1:0] KIND_FALLBACK = 2'd2;
  localparam [3:0] ST_ABORTED = 4'd6;
  localparam [3:0] ST_TIMEOUT = 4'd7;

  // STREAM PORTS
  a_cmd_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_cmd_tvalid && !s_cmd_tready |=> s_cmd_tvalid && $stable(
      s_cmd_tdata
  ) && $stable(
      s_cmd_tlast
  ));

  a_cpl_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cpl_tvalid && !m_cpl_tready |=> m_cpl_tvalid && $stable(
      m_cpl_tdata
  ));

  a_dma_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_cpl_valid && !cmd_dma_cpl_ready |=> dma_cpl_valid && $stable(
      dma_cpl_data
  ));

  a_enc_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_cpl_valid && !cmd_enc_cpl_ready |=> enc_cpl_valid && $stable(
      enc_cpl_data
  ));

  a_enc_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_enc_valid && !enc_cmd_ready |=> cmd_enc_valid && $stable(
      cmd_enc_job
  ));

  a_hdd_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_hdd_valid && !hdd_cmd_ready |=> cmd_hdd_valid && $stable(
      cmd_hdd_job
  ) && $stable(
      cmd_hdd_zero
  ) && $stable(
      cmd_hdd_erased
  ));

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_cmd_tready);

  // TRACKER SHADOW
  // owed: accepted and not yet committed; queued: committed and not yet sent
  reg  [TAGS-1:0] chk_owed_q;
  reg  [TAGS-1:0] chk_queued_q;
  wire [TAGS-1:0] chk_prs_commit = {{(TAGS - 1) {1'b0}}, prs_cpl_commit} << prs_cpl_commit_tag;
  wire [TAGS-1:0] chk_dma_commit = {{(TAGS - 1) {1'b0}}, cpq_dma_commit} << dma_cpl_data[4:0];
  wire [TAGS-1:0] chk_enc_commit = {{(TAGS - 1) {1'b0}}, cpq_enc_commit} << enc_cpl_data[4:0];
  wire [TAGS-1:0] chk_alloc = {{(TAGS - 1) {1'b0}}, prs_alloc_valid} << prs_alloc_tag;
  wire [TAGS-1:0] chk_free = {{(TAGS - 1) {1'b0}}, cpq_free_valid} << cpq_free_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_owed_q   <= {TAGS{1'b0}};
      chk_queued_q <= {TAGS{1'b0}};
    end else begin
      chk_owed_q <= (chk_owed_q | chk_alloc) & ~chk_prs_commit & ~chk_dma_commit & ~chk_enc_commit;
      chk_queued_q <= (chk_queued_q | chk_prs_commit | chk_dma_commit | chk_enc_commit) & ~chk_free;
    end
  end

  a_alloc_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_alloc_valid |-> !trk_active[prs_alloc_tag]);

  // A header-only error frame is accepted and committed in the same cycle
  a_prs_commit_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_cpl_commit |-> (chk_owed_q[prs_cpl_commit_tag] || chk_alloc[prs_cpl_commit_tag]));

  a_dma_commit_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpq_dma_commit |-> chk_owed_q[dma_cpl_data[4:0]] && trk_active[dma_cpl_data[4:0]]);

  a_enc_commit_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpq_enc_commit |-> chk_owed_q[enc_cpl_data[4:0]] && trk_active[enc_cpl_data[4:0]]);

  a_commits_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prs_cpl_commit && cpq_dma_commit |-> prs_cpl_commit_tag != dma_cpl_data[4:0])
      and (prs_cpl_commit && cpq_enc_commit |-> prs_cpl_commit_tag != enc_cpl_data[4:0]));

  // The completion queue has one write port
  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {prs_cpl_valid, cpq_dma_commit, cpq_enc_commit}
  ));

  a_enc_cpl_path :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_cpl_valid |-> enc_cpl_data[13:12] == PATH_ENCODE);

  // ENCODE JOB QUEUE
  a_enc_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) prs_enc_valid |-> enc_queue_in_ready);

  a_enc_queue_within_tags :
  assert property (@(posedge clk) disable iff (!rst_n) enc_queue_count <= $countones(trk_active));

  a_enc_job_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_enc_valid |-> trk_active[cmd_enc_job[4:0]] && chk_owed_q[cmd_enc_job[4:0]]);

  a_enc_job_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_enc_valid |-> cmd_enc_job[6:5] == KIND_ENCODE && cmd_enc_job[51:49] == 3'd0);

  a_cpl_only_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpq_free_valid |-> chk_queued_q[cpq_free_tag] && trk_active[cpq_free_tag]);

  a_active_is_owed_or_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_active == (chk_owed_q | chk_queued_q) && (chk_owed_q & chk_queued_q) == {TAGS{1'b0}});

  a_kill_only_active :
  assert property (@(posedge clk) disable iff (!rst_n) (cmd_kill_mask & ~trk_active) == {TAGS{1'b0}});

  // NEIGHBOUR RULES
  // The formal proof of the tracker assumes these of the parser, the output path and the encoder
  wire [TAGS-1:0] chk_dma_offer = {{(TAGS - 1) {1'b0}}, dma_cpl_valid} << dma_cpl_data[4:0];
  wire [TAGS-1:0] chk_enc_offer = {{(TAGS - 1) {1'b0}}, enc_cpl_valid} << enc_cpl_data[4:0];

  a_offer_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((chk_dma_offer | chk_enc_offer) & ~chk_owed_q) == {TAGS{1'b0}}
      && (chk_dma_offer & chk_enc_offer) == {TAGS{1'b0}});

  a_prs_commit_not_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_prs_commit & (chk_dma_offer | chk_enc_offer)) == {TAGS{1'b0}});

  a_prs_commit_with_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_cpl_commit && prs_alloc_valid |-> prs_cpl_commit_tag == prs_alloc_tag);

  // KILL MARKS
  // A completion committed or offered this cycle settles its tag against aborts and timeouts
  wire [TAGS-1:0] chk_settled = chk_prs_commit | chk_dma_commit | chk_enc_commit | chk_dma_offer
      | chk_enc_offer;
  wire [TAGS-1:0] chk_open = chk_owed_q & ~chk_settled;
  wire [TAGS-1:0] chk_abort = ({{(TAGS - 1) {1'b0}}, prs_abort_valid} << prs_abort_tag)
      | ({{(TAGS - 1) {1'b0}}, reg_abort_valid} << reg_abort_tag);

  a_kill_rises_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> (cmd_kill_mask & ~$past(cmd_kill_mask) & ~$past(chk_open)) == {TAGS{1'b0}});

  a_abort_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> ($past(chk_abort & chk_open) & ~cmd_kill_mask) == {TAGS{1'b0}});

  // A kill stays visible until the tag's completion leaves, so the job still completes once
  a_kill_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> ($past(cmd_kill_mask & ~chk_free) & ~cmd_kill_mask) == {TAGS{1'b0}});

  a_timeout_is_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_kill_timeout & ~cmd_kill_mask) == {TAGS{1'b0}});

  a_kill_kind_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> ($past(cmd_kill_mask & ~chk_free) & (cmd_kill_timeout ^ $past(cmd_kill_timeout)))
      == {TAGS{1'b0}});

  // IGNORED ABORTS
  // Every abort of a cycle either raises a kill mark that no timeout raised, or reaches the
  // statistics as ignored in the next cycle. A kill that the encoder did not honour is
  // counted when its completion is committed.
  wire [`BGN_SIZE_CPL_STATUS_W-1:0] chk_enc_status = enc_cpl_data[11:8];
  wire chk_enc_lost = cpq_enc_commit && cmd_kill_mask[enc_cpl_data[4:0]]
      && chk_enc_status != ST_ABORTED && chk_enc_status != ST_TIMEOUT;
  wire [2:0] chk_aborts = 3'(prs_abort_valid) + 3'(reg_abort_valid) + 3'(chk_enc_lost);
  wire [2:0] chk_marked_aborts = 3'(prs_abort_valid && cmd_kill_mask[prs_abort_tag])
      + 3'(reg_abort_valid && cmd_kill_mask[reg_abort_tag]);

  a_ignored_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> 3'(cmd_ignored_aborts) + 3'($countones(cmd_kill_mask & ~$past(cmd_kill_mask) & ~cmd_kill_timeout))
      == $past(chk_aborts));

  // An abort of a tag that is already marked changes nothing, so it is counted
  a_marked_abort_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> 3'(cmd_ignored_aborts) >= $past(chk_marked_aborts));

  // The tracker's own copy of the shadow
  a_queued_matches :
  assert property (@(posedge clk) disable iff (!rst_n) trk_queued_q == chk_queued_q);

  // CODES IN USE
  reg [`BGN_SIZE_CODE_IDX_W-1:0] chk_code_q[0:TAGS-1];
  reg [`BGN_SIZE_CODES-1:0] chk_code_busy;

  always @(posedge clk) begin
    for (int tag = 0; tag < TAGS; tag++) begin
      if (chk_alloc[tag]) chk_code_q[tag] <= prs_alloc_code;
    end
  end

  always_comb begin
    chk_code_busy = 8'd0;
    for (int tag = 0; tag < TAGS; tag++) begin
      if (trk_active[tag]) chk_code_busy[chk_code_q[tag]] = 1'b1;
    end
    if (prs_alloc_valid) chk_code_busy[prs_alloc_code] = 1'b1;
  end

  a_code_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_code_busy == chk_code_busy);

  a_active_count :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_active_tags == $countones(trk_active));

  // The completion queue holds one entry per committed tag, at most 32
  a_cpl_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prs_cpl_commit || cpq_dma_commit || cpq_enc_commit) |-> $countones(
      chk_queued_q
  ) < TAGS);

  // PAGE POOL
  wire [PAGES-1:0] chk_page_used = ~pool_free_q;

  a_page_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) prs_take |-> pool_free_q[pool_alloc_page]);

  a_page_release_used :
  assert property (@(posedge clk) disable iff (!rst_n) (pool_release & pool_free_q) == '0);

  a_hdd_free_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdd_pg_free_valid |-> chk_page_used[hdd_pg_free_idx]);

  a_syn_answer_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_page_valid |-> chk_page_used[syn_page_idx]);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_free_pages == $countones(pool_free_q));

  // A soft job takes three pages, every other decode job one. A page of a failed
  // frame that waits for its syndrome answer belongs to no tag.
  a_pages_within_tags :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      chk_page_used & ~pool_drop_q
  ) <= 3 * $countones(
      trk_active
  ));

  // A page is read by one client at a time, the one whose job owns it
  a_page_one_client :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((pg_hdd_hit & pg_sch_hit) | (pg_hdd_hit & pg_dma_hit) | (pg_sch_hit & pg_dma_hit)) == '0);

  a_page_read_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((pg_sch_hit | pg_dma_hit) & pool_free_q) == '0);

  // SOFT JOB QUEUE
  a_sch_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_sch_valid && !sch_cmd_ready |=> cmd_sch_valid && $stable(
      cmd_sch_job
  ));

  a_sch_job_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_sch_valid |-> trk_active[cmd_sch_job[4:0]] && chk_owed_q[cmd_sch_job[4:0]]);

  a_sch_job_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_sch_valid |-> cmd_sch_job[6:5] == KIND_SOFT || cmd_sch_job[6:5] == KIND_FALLBACK);

  a_sch_job_pages :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_sch_valid |-> chk_page_used[cmd_sch_job[51:49]] && chk_page_used[cmd_sch_job[54:52]]
      && chk_page_used[cmd_sch_job[57:55]]);

  a_fallback_not_erased :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_sch_valid && cmd_sch_job[6:5] == KIND_FALLBACK |-> !cmd_sch_job[59]
      && cmd_sch_job[54:52] == cmd_sch_job[51:49] && cmd_sch_job[57:55] == cmd_sch_job[51:49]);

  // FALLBACK
  a_fallback_active :
  assert property (@(posedge clk) disable iff (!rst_n) (cmd_fallback_mask & ~trk_active) == '0);

  a_fast_end_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_fast_end_valid |-> trk_active[dma_fast_end_tag]);

  a_held_used :
  assert property (@(posedge clk) disable iff (!rst_n) (pool_held_q & pool_free_q) == '0);

endmodule

bind bgn_cmd bgn_cmd_chk u_bgn_cmd_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_cmd_tvalid      (s_cmd_tvalid),
    .s_cmd_tready      (s_cmd_tready),
    .s_cmd_tdata       (s_cmd_tdata),
    .s_cmd_tlast       (s_cmd_tlast),
    .m_cpl_tvalid      (m_cpl_tvalid),
    .m_cpl_tready      (m_cpl_tready),
    .m_cpl_tdata       (m_cpl_tdata),
    .dma_cpl_valid     (dma_cpl_valid),
    .cmd_dma_cpl_ready (cmd_dma_cpl_ready),
    .dma_cpl_data      (dma_cpl_data),
    .enc_cpl_valid     (enc_cpl_valid),
    .cmd_enc_cpl_ready (cmd_enc_cpl_ready),
    .enc_cpl_data      (enc_cpl_data),
    .cmd_enc_valid     (cmd_enc_valid),
    .enc_cmd_ready     (enc_cmd_ready),
    .cmd_enc_job       (cmd_enc_job),
    .prs_enc_valid     (prs_enc_valid),
    .enc_queue_in_ready(enc_queue_in_ready),
    .enc_queue_count   (enc_queue_count),
    .cmd_hdd_valid     (cmd_hdd_valid),
    .hdd_cmd_ready     (hdd_cmd_ready),
    .cmd_hdd_job       (cmd_hdd_job),
    .cmd_hdd_zero      (cmd_hdd_zero),
    .cmd_hdd_erased    (cmd_hdd_erased),
    .syn_page_valid    (syn_page_valid),
    .syn_page_idx      (syn_page_idx),
    .hdd_pg_free_valid (hdd_pg_free_valid),
    .hdd_pg_free_idx   (hdd_pg_free_idx),
    .cmd_kill_mask     (cmd_kill_mask),
    .cmd_free_pages    (cmd_free_pages),
    .cmd_active_tags   (cmd_active_tags),
    .trk_active        (trk_active),
    .prs_alloc_valid   (prs_alloc_valid),
    .prs_alloc_tag     (prs_alloc_tag),
    .prs_alloc_code    (prs_alloc_code),
    .prs_abort_valid   (prs_abort_valid),
    .prs_abort_tag     (prs_abort_tag),
    .reg_abort_valid   (reg_abort_valid),
    .reg_abort_tag     (reg_abort_tag),
    .cmd_kill_timeout  (cmd_kill_timeout),
    .cmd_code_busy     (cmd_code_busy),
    .cmd_ignored_aborts(cmd_ignored_aborts),
    .trk_queued_q      (u_tracker.trk_queued_q),
    .prs_cpl_commit    (prs_cpl_commit),
    .prs_cpl_valid     (prs_cpl_valid),
    .prs_cpl_commit_tag(prs_cpl_commit_tag),
    .cpq_dma_commit    (cpq_dma_commit),
    .cpq_enc_commit    (cpq_enc_commit),
    .cpq_free_valid    (cpq_free_valid),
    .cpq_free_tag      (cpq_free_tag),
    .prs_take          (prs_take),
    .pool_alloc_page   (pool_alloc_page),
    .pool_free_q       (u_pool.pool_free_q),
    .pool_release      (u_pool.pool_release),
    .pool_held_q       (u_pool.pool_held_q),
    .pool_drop_q       (u_pool.pool_drop_q),
    .cmd_sch_valid     (cmd_sch_valid),
    .sch_cmd_ready     (sch_cmd_ready),
    .cmd_sch_job       (cmd_sch_job),
    .cmd_fallback_mask (cmd_fallback_mask),
    .dma_fast_end_valid(dma_fast_end_valid),
    .dma_fast_end_tag  (dma_fast_end_tag),
    .pg_hdd_hit        (pg_hdd_hit),
    .pg_sch_hit        (pg_sch_hit),
    .pg_dma_hit        (pg_dma_hit)
);
