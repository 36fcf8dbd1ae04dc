// Stream, tracker and page-pool assertions for bgn_cmd.
module bgn_cmd_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         s_cmd_tvalid,
    input wire         s_cmd_tready,
    input wire [127:0] s_cmd_tdata,
    input wire         s_cmd_tlast,
    input wire         m_cpl_tvalid,
    input wire         m_cpl_tready,
    input wire [ 63:0] m_cpl_tdata,
    input wire         dma_cpl_valid,
    input wire         cmd_dma_cpl_ready,
    input wire [ 63:0] dma_cpl_data,
    input wire         enc_cpl_valid,
    input wire         cmd_enc_cpl_ready,
    input wire [ 63:0] enc_cpl_data,
    input wire         cmd_enc_valid,
    input wire         enc_cmd_ready,
    input wire [ 51:0] cmd_enc_job,
    input wire         prs_enc_valid,
    input wire         enc_queue_in_ready,
    input wire [  5:0] enc_queue_count,
    input wire         cmd_hdd_valid,
    input wire         hdd_cmd_ready,
    input wire [ 51:0] cmd_hdd_job,
    input wire         cmd_hdd_zero,
    input wire         cmd_hdd_erased,
    input wire         syn_page_valid,
    input wire [  2:0] syn_page_idx,
    input wire         hdd_pg_free_valid,
    input wire [  2:0] hdd_pg_free_idx,
    input wire [ 31:0] cmd_kill_mask,
    input wire [  3:0] cmd_free_pages,
    input wire [  5:0] cmd_active_tags,
    input wire [ 31:0] trk_active,
    input wire         prs_alloc_valid,
    input wire [  4:0] prs_alloc_tag,
    input wire         prs_cpl_commit,
    input wire         prs_cpl_valid,
    input wire [  4:0] prs_cpl_commit_tag,
    input wire         cpq_dma_commit,
    input wire         cpq_enc_commit,
    input wire         cpq_free_valid,
    input wire [  4:0] cpq_free_tag,
    input wire         prs_start,
    input wire [  2:0] pool_alloc_page,
    input wire         prs_page_free_valid,
    input wire [  2:0] prs_page_free_idx
);

  localparam integer TAGS = 32;
  localparam integer PAGES = 8;
  localparam [1:0] KIND_ENCODE = 2'd3;
  localparam [1:0] PATH_ENCODE = 2'd3;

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

  a_active_count :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_active_tags == $countones(trk_active));

  // The completion queue holds one entry per committed tag, at most 32
  a_cpl_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prs_cpl_commit || cpq_dma_commit || cpq_enc_commit) |-> $countones(
      chk_queued_q
  ) < TAGS);

  // PAGE POOL SHADOW
  // loaded: columns written, waiting for the stream syndrome or the fast path
  reg [PAGES-1:0] chk_page_used_q;
  wire [PAGES-1:0] chk_page_take = {{(PAGES - 1) {1'b0}}, prs_start} << pool_alloc_page;
  wire [PAGES-1:0] chk_page_prs_free = {{(PAGES - 1) {1'b0}}, prs_page_free_valid} << prs_page_free_idx;
  wire [PAGES-1:0] chk_page_hdd_free = {{(PAGES - 1) {1'b0}}, hdd_pg_free_valid} << hdd_pg_free_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_page_used_q <= {PAGES{1'b0}};
    end else begin
      chk_page_used_q <= (chk_page_used_q | chk_page_take) & ~chk_page_prs_free & ~chk_page_hdd_free;
    end
  end

  a_page_take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_start |-> !chk_page_used_q[pool_alloc_page]);

  a_page_release_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!prs_page_free_valid || chk_page_used_q[prs_page_free_idx])
      && (!hdd_pg_free_valid || chk_page_used_q[hdd_pg_free_idx]));

  a_page_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_page_free_valid && hdd_pg_free_valid |-> prs_page_free_idx != hdd_pg_free_idx);

  a_syn_answer_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_page_valid |-> chk_page_used_q[syn_page_idx]);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_free_pages == PAGES - $countones(
      chk_page_used_q
  ));

  a_pages_within_tags :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      chk_page_used_q
  ) <= $countones(
      trk_active
  ));

endmodule

bind bgn_cmd bgn_cmd_chk u_bgn_cmd_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_cmd_tvalid       (s_cmd_tvalid),
    .s_cmd_tready       (s_cmd_tready),
    .s_cmd_tdata        (s_cmd_tdata),
    .s_cmd_tlast        (s_cmd_tlast),
    .m_cpl_tvalid       (m_cpl_tvalid),
    .m_cpl_tready       (m_cpl_tready),
    .m_cpl_tdata        (m_cpl_tdata),
    .dma_cpl_valid      (dma_cpl_valid),
    .cmd_dma_cpl_ready  (cmd_dma_cpl_ready),
    .dma_cpl_data       (dma_cpl_data),
    .enc_cpl_valid      (enc_cpl_valid),
    .cmd_enc_cpl_ready  (cmd_enc_cpl_ready),
    .enc_cpl_data       (enc_cpl_data),
    .cmd_enc_valid      (cmd_enc_valid),
    .enc_cmd_ready      (enc_cmd_ready),
    .cmd_enc_job        (cmd_enc_job),
    .prs_enc_valid      (prs_enc_valid),
    .enc_queue_in_ready (enc_queue_in_ready),
    .enc_queue_count    (enc_queue_count),
    .cmd_hdd_valid      (cmd_hdd_valid),
    .hdd_cmd_ready      (hdd_cmd_ready),
    .cmd_hdd_job        (cmd_hdd_job),
    .cmd_hdd_zero       (cmd_hdd_zero),
    .cmd_hdd_erased     (cmd_hdd_erased),
    .syn_page_valid     (syn_page_valid),
    .syn_page_idx       (syn_page_idx),
    .hdd_pg_free_valid  (hdd_pg_free_valid),
    .hdd_pg_free_idx    (hdd_pg_free_idx),
    .cmd_kill_mask      (cmd_kill_mask),
    .cmd_free_pages     (cmd_free_pages),
    .cmd_active_tags    (cmd_active_tags),
    .trk_active         (trk_active),
    .prs_alloc_valid    (prs_alloc_valid),
    .prs_alloc_tag      (prs_alloc_tag),
    .prs_cpl_commit     (prs_cpl_commit),
    .prs_cpl_valid      (prs_cpl_valid),
    .prs_cpl_commit_tag (prs_cpl_commit_tag),
    .cpq_dma_commit     (cpq_dma_commit),
    .cpq_enc_commit     (cpq_enc_commit),
    .cpq_free_valid     (cpq_free_valid),
    .cpq_free_tag       (cpq_free_tag),
    .prs_start          (prs_start),
    .pool_alloc_page    (pool_alloc_page),
    .prs_page_free_valid(prs_page_free_valid),
    .prs_page_free_idx  (prs_page_free_idx)
);
