// Command unit: parser, page pool, job queues, tag tracker and completion queue.
`include "bgn_size.vh"

module bgn_cmd (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               s_cmd_tvalid,
    output wire                               s_cmd_tready,
    input  wire [        `BGN_SIZE_CMD_W-1:0] s_cmd_tdata,
    input  wire                               s_cmd_tlast,
    output wire                               m_cpl_tvalid,
    input  wire                               m_cpl_tready,
    output wire [        `BGN_SIZE_CPL_W-1:0] m_cpl_tdata,
    input  wire [        `BGN_SIZE_CODES-1:0] reg_code_valid,
    input  wire [    `BGN_SIZE_Z_TABLE_W-1:0] reg_code_z,
    input  wire [   `BGN_SIZE_NB_TABLE_W-1:0] reg_code_nb,
    input  wire [`BGN_SIZE_CYCLE_LIMIT_W-1:0] reg_cycle_limit,
    input  wire                               reg_abort_valid,
    input  wire [        `BGN_SIZE_TAG_W-1:0] reg_abort_tag,
    input  wire                               reg_fallback_en,
    output wire                               cmd_col_valid,
    output wire                               cmd_col_first,
    output wire                               cmd_col_last,
    output wire [        `BGN_SIZE_COL_W-1:0] cmd_col_idx,
    output wire [       `BGN_SIZE_PAGE_W-1:0] cmd_col_page,
    output wire [   `BGN_SIZE_CODE_IDX_W-1:0] cmd_col_code,
    output wire [     `BGN_SIZE_COL_BITS-1:0] cmd_col_data,
    input  wire                               syn_page_valid,
    input  wire [       `BGN_SIZE_PAGE_W-1:0] syn_page_idx,
    input  wire                               syn_page_zero,
    input  wire                               syn_page_erased,
    input  wire                               hdd_pg_rd_en,
    input  wire [  `BGN_SIZE_PAGE_ADDR_W-1:0] hdd_pg_rd_addr,
    output wire [     `BGN_SIZE_COL_BITS-1:0] cmd_pg_rd_data,
    input  wire                               sch_pg_rd_en,
    input  wire [     3*`BGN_SIZE_PAGE_W-1:0] sch_pg_rd_pages,
    input  wire [        `BGN_SIZE_COL_W-1:0] sch_pg_rd_col,
    output wire [   3*`BGN_SIZE_COL_BITS-1:0] cmd_sch_pg_rd_data,
    input  wire                               dma_pg_rd_en,
    input  wire [       `BGN_SIZE_PAGE_W-1:0] dma_pg_rd_page,
    input  wire [        `BGN_SIZE_COL_W-1:0] dma_pg_rd_col,
    output wire [     `BGN_SIZE_COL_BITS-1:0] cmd_dma_pg_rd_data,
    output wire                               cmd_hdd_valid,
    input  wire                               hdd_cmd_ready,
    output wire [        `BGN_SIZE_JOB_W-1:0] cmd_hdd_job,
    output wire                               cmd_hdd_zero,
    output wire                               cmd_hdd_erased,
    input  wire                               hdd_pg_free_valid,
    input  wire [       `BGN_SIZE_PAGE_W-1:0] hdd_pg_free_idx,
    output wire                               cmd_sch_valid,
    input  wire                               sch_cmd_ready,
    output wire [       `BGN_SIZE_SJOB_W-1:0] cmd_sch_job,
    output wire [         `BGN_SIZE_TAGS-1:0] cmd_fallback_mask,
    input  wire                               dma_fast_end_valid,
    input  wire [        `BGN_SIZE_TAG_W-1:0] dma_fast_end_tag,
    input  wire                               dma_fast_end_fallback,
    input  wire [        `BGN_SIZE_PAGES-1:0] dma_pg_free_mask,
    output wire                               cmd_enc_valid,
    input  wire                               enc_cmd_ready,
    output wire [        `BGN_SIZE_JOB_W-1:0] cmd_enc_job,
    output wire [         `BGN_SIZE_TAGS-1:0] cmd_kill_mask,
    output wire [         `BGN_SIZE_TAGS-1:0] cmd_kill_timeout,
    input  wire                               dma_cpl_valid,
    output wire                               cmd_dma_cpl_ready,
    input  wire [        `BGN_SIZE_CPL_W-1:0] dma_cpl_data,
    input  wire                               enc_cpl_valid,
    output wire                               cmd_enc_cpl_ready,
    input  wire [        `BGN_SIZE_CPL_W-1:0] enc_cpl_data,
    output wire [        `BGN_SIZE_CODES-1:0] cmd_code_busy,
    output wire                               cmd_cpl_pending,
    output wire                               cmd_cpl_fire,
    output wire                               cmd_busy,
    output wire                               cmd_dup_tag,
    output wire [  `BGN_SIZE_ABORT_IGN_W-1:0] cmd_ignored_aborts,
    output wire [          `BGN_SIZE_TAG_W:0] cmd_active_tags,
    output wire [         `BGN_SIZE_PAGE_W:0] cmd_free_pages,
    output wire                               cmd_hdr_fire,
    output wire                               cmd_hdr_idle,
    input  wire                               pwr_cmd_close
);

  `include "bgn_defs.vh"

  localparam integer FILL_W = $clog2(BGN_COL_BITS + 1);

  // PARSER OUTPUTS
  wire                        prs_alloc_valid;
  wire [       BGN_TAG_W-1:0] prs_alloc_tag;
  wire [  BGN_CODE_IDX_W-1:0] prs_alloc_code;
  wire                        prs_start;
  wire [BGN_JOB_PAGE_LSB-1:0] prs_start_job;
  wire                        prs_take;
  wire                        prs_hard_done;
  wire [      BGN_PAGE_W-1:0] prs_hard_page;
  wire                        prs_loaded;
  wire [    3*BGN_PAGE_W-1:0] prs_loaded_pages;
  wire                        prs_enc_valid;
  wire [BGN_JOB_PAGE_LSB-1:0] prs_enc_job;
  wire [       BGN_PAGES-1:0] prs_page_free_mask;
  wire                        prs_abort_valid;
  wire [       BGN_TAG_W-1:0] prs_abort_tag;
  wire                        prs_cpl_commit;
  wire [       BGN_TAG_W-1:0] prs_cpl_commit_tag;
  wire                        prs_cpl_valid;
  wire [       BGN_CPL_W-1:0] prs_cpl_data;

  // GEARBOX BEAT
  wire                        gbx_beat_valid;
  wire                        gbx_beat_syn;
  wire [       BGN_CMD_W-1:0] gbx_beat_data;
  wire [          FILL_W-1:0] gbx_beat_fill;
  wire [                 7:0] gbx_beat_rem;
  wire                        gbx_beat_end;
  wire [       BGN_COL_W-1:0] gbx_beat_col;
  wire                        gbx_beat_first;
  wire                        gbx_beat_last;
  wire [      BGN_PAGE_W-1:0] gbx_beat_page;
  wire [  BGN_CODE_IDX_W-1:0] gbx_beat_code;
  wire [         BGN_Z_W-1:0] gbx_beat_z;

  // PAGE WRITES AND READS
  wire                        gbx_wr_en;
  wire [      BGN_PAGE_W-1:0] gbx_wr_page;
  wire [       BGN_COL_W-1:0] gbx_wr_col;
  wire [    BGN_COL_BITS-1:0] gbx_wr_data;
  // The checker reads the page hits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       BGN_PAGES-1:0] pg_hdd_hit;
  wire [       BGN_PAGES-1:0] pg_sch_hit;
  wire [       BGN_PAGES-1:0] pg_dma_hit;
  /* verilator lint_on UNUSEDSIGNAL */

  // POOL, TRACKER AND QUEUE
  wire [      BGN_PAGE_W-1:0] pool_alloc_page;
  wire [        BGN_TAGS-1:0] trk_active;
  wire                        cpq_dma_commit;
  wire                        cpq_enc_commit;
  wire                        cpq_free_valid;
  wire [       BGN_TAG_W-1:0] cpq_free_tag;

  bgn_cmd_parser u_parser (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_cmd_tvalid      (s_cmd_tvalid),
      .s_cmd_tready      (s_cmd_tready),
      .s_cmd_tdata       (s_cmd_tdata),
      .s_cmd_tlast       (s_cmd_tlast),
      .pwr_cmd_close     (pwr_cmd_close),
      .reg_code_valid    (reg_code_valid),
      .reg_code_z        (reg_code_z),
      .reg_code_nb       (reg_code_nb),
      .trk_active        (trk_active),
      .trk_kill_mask     (cmd_kill_mask),
      .trk_kill_timeout  (cmd_kill_timeout),
      .pool_free_count   (cmd_free_pages),
      .pool_alloc_page   (pool_alloc_page),
      .prs_alloc_valid   (prs_alloc_valid),
      .prs_alloc_tag     (prs_alloc_tag),
      .prs_alloc_code    (prs_alloc_code),
      .prs_start         (prs_start),
      .prs_start_job     (prs_start_job),
      .prs_take          (prs_take),
      .prs_hard_done     (prs_hard_done),
      .prs_hard_page     (prs_hard_page),
      .prs_loaded        (prs_loaded),
      .prs_loaded_pages  (prs_loaded_pages),
      .prs_enc_valid     (prs_enc_valid),
      .prs_enc_job       (prs_enc_job),
      .prs_page_free_mask(prs_page_free_mask),
      .prs_abort_valid   (prs_abort_valid),
      .prs_abort_tag     (prs_abort_tag),
      .prs_dup_tag       (cmd_dup_tag),
      .prs_cpl_commit    (prs_cpl_commit),
      .prs_cpl_commit_tag(prs_cpl_commit_tag),
      .prs_cpl_valid     (prs_cpl_valid),
      .prs_cpl_data      (prs_cpl_data),
      .prs_hdr_fire      (cmd_hdr_fire),
      .prs_hdr_idle      (cmd_hdr_idle),
      .gbx_beat_valid    (gbx_beat_valid),
      .gbx_beat_syn      (gbx_beat_syn),
      .gbx_beat_data     (gbx_beat_data),
      .gbx_beat_fill     (gbx_beat_fill),
      .gbx_beat_rem      (gbx_beat_rem),
      .gbx_beat_end      (gbx_beat_end),
      .gbx_beat_col      (gbx_beat_col),
      .gbx_beat_first    (gbx_beat_first),
      .gbx_beat_last     (gbx_beat_last),
      .gbx_beat_page     (gbx_beat_page),
      .gbx_beat_code     (gbx_beat_code),
      .gbx_beat_z        (gbx_beat_z)
  );

  bgn_cmd_gearbox u_gearbox (
      .clk           (clk),
      .rst_n         (rst_n),
      .gbx_beat_valid(gbx_beat_valid),
      .gbx_beat_syn  (gbx_beat_syn),
      .gbx_beat_data (gbx_beat_data),
      .gbx_beat_fill (gbx_beat_fill),
      .gbx_beat_rem  (gbx_beat_rem),
      .gbx_beat_end  (gbx_beat_end),
      .gbx_beat_col  (gbx_beat_col),
      .gbx_beat_first(gbx_beat_first),
      .gbx_beat_last (gbx_beat_last),
      .gbx_beat_page (gbx_beat_page),
      .gbx_beat_code (gbx_beat_code),
      .gbx_beat_z    (gbx_beat_z),
      .cmd_col_valid (cmd_col_valid),
      .cmd_col_first (cmd_col_first),
      .cmd_col_last  (cmd_col_last),
      .cmd_col_idx   (cmd_col_idx),
      .cmd_col_page  (cmd_col_page),
      .cmd_col_code  (cmd_col_code),
      .cmd_col_data  (cmd_col_data),
      .gbx_wr_en     (gbx_wr_en),
      .gbx_wr_page   (gbx_wr_page),
      .gbx_wr_col    (gbx_wr_col),
      .gbx_wr_data   (gbx_wr_data)
  );

  bgn_cmd_pages u_pages (
      .clk               (clk),
      .rst_n             (rst_n),
      .gbx_wr_en         (gbx_wr_en),
      .gbx_wr_page       (gbx_wr_page),
      .gbx_wr_col        (gbx_wr_col),
      .gbx_wr_data       (gbx_wr_data),
      .hdd_pg_rd_en      (hdd_pg_rd_en),
      .hdd_pg_rd_addr    (hdd_pg_rd_addr),
      .cmd_pg_rd_data    (cmd_pg_rd_data),
      .sch_pg_rd_en      (sch_pg_rd_en),
      .sch_pg_rd_pages   (sch_pg_rd_pages),
      .sch_pg_rd_col     (sch_pg_rd_col),
      .cmd_sch_pg_rd_data(cmd_sch_pg_rd_data),
      .dma_pg_rd_en      (dma_pg_rd_en),
      .dma_pg_rd_page    (dma_pg_rd_page),
      .dma_pg_rd_col     (dma_pg_rd_col),
      .cmd_dma_pg_rd_data(cmd_dma_pg_rd_data),
      .pg_hdd_hit        (pg_hdd_hit),
      .pg_sch_hit        (pg_sch_hit),
      .pg_dma_hit        (pg_dma_hit)
  );

  bgn_cmd_pool u_pool (
      .clk                  (clk),
      .rst_n                (rst_n),
      .prs_start            (prs_start),
      .prs_start_job        (prs_start_job),
      .prs_take             (prs_take),
      .pool_alloc_page      (pool_alloc_page),
      .pool_free_count      (cmd_free_pages),
      .prs_page_free_mask   (prs_page_free_mask),
      .prs_hard_done        (prs_hard_done),
      .prs_hard_page        (prs_hard_page),
      .prs_loaded           (prs_loaded),
      .prs_loaded_pages     (prs_loaded_pages),
      .hdd_pg_free_valid    (hdd_pg_free_valid),
      .hdd_pg_free_idx      (hdd_pg_free_idx),
      .syn_page_valid       (syn_page_valid),
      .syn_page_idx         (syn_page_idx),
      .syn_page_zero        (syn_page_zero),
      .syn_page_erased      (syn_page_erased),
      .reg_fallback_en      (reg_fallback_en),
      .cmd_hdd_valid        (cmd_hdd_valid),
      .hdd_cmd_ready        (hdd_cmd_ready),
      .cmd_hdd_job          (cmd_hdd_job),
      .cmd_hdd_zero         (cmd_hdd_zero),
      .cmd_hdd_erased       (cmd_hdd_erased),
      .cmd_sch_valid        (cmd_sch_valid),
      .sch_cmd_ready        (sch_cmd_ready),
      .cmd_sch_job          (cmd_sch_job),
      .cmd_fallback_mask    (cmd_fallback_mask),
      .dma_fast_end_valid   (dma_fast_end_valid),
      .dma_fast_end_tag     (dma_fast_end_tag),
      .dma_fast_end_fallback(dma_fast_end_fallback),
      .dma_pg_free_mask     (dma_pg_free_mask)
  );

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
      .cpq_dma_commit_tag   (dma_cpl_data[BGN_CPL_TAG_LSB+:BGN_TAG_W]),
      .enc_cpl_valid        (enc_cpl_valid),
      .cpq_enc_commit       (cpq_enc_commit),
      .cpq_enc_commit_tag   (enc_cpl_data[BGN_CPL_TAG_LSB+:BGN_TAG_W]),
      .cpq_enc_commit_status(enc_cpl_data[BGN_CPL_STATUS_LSB+:BGN_CPL_STATUS_W]),
      .cpq_free_valid       (cpq_free_valid),
      .cpq_free_tag         (cpq_free_tag),
      .trk_active           (trk_active),
      .trk_kill_mask        (cmd_kill_mask),
      .trk_kill_timeout     (cmd_kill_timeout),
      .trk_code_busy        (cmd_code_busy),
      .trk_active_count     (cmd_active_tags),
      .trk_ignored_aborts   (cmd_ignored_aborts)
  );

  bgn_cmd_cplq u_cplq (
      .clk              (clk),
      .rst_n            (rst_n),
      .prs_cpl_valid    (prs_cpl_valid),
      .prs_cpl_data     (prs_cpl_data),
      .dma_cpl_valid    (dma_cpl_valid),
      .cmd_dma_cpl_ready(cmd_dma_cpl_ready),
      .dma_cpl_data     (dma_cpl_data),
      .enc_cpl_valid    (enc_cpl_valid),
      .cmd_enc_cpl_ready(cmd_enc_cpl_ready),
      .enc_cpl_data     (enc_cpl_data),
      .m_cpl_tvalid     (m_cpl_tvalid),
      .m_cpl_tready     (m_cpl_tready),
      .m_cpl_tdata      (m_cpl_tdata),
      .cpq_dma_commit   (cpq_dma_commit),
      .cpq_enc_commit   (cpq_enc_commit),
      .cpq_free_valid   (cpq_free_valid),
      .cpq_free_tag     (cpq_free_tag),
      .cmd_cpl_pending  (cmd_cpl_pending)
  );

  // ENCODE JOB QUEUE
  // Every entry is an active tag, so 32 entries never refuse a push and an
  // encode header never waits for the encoder. The checker reads the ready and the count.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        enc_queue_in_ready;
  wire [         BGN_TAG_W:0] enc_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BGN_JOB_PAGE_LSB-1:0] enc_queue_out;

  bgn_fifo #(
      .WIDTH (BGN_JOB_PAGE_LSB),
      .DEPTH (BGN_TAGS),
      .ADDR_W(BGN_TAG_W)
  ) u_enc_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (prs_enc_valid),
      .fifo_in_ready (enc_queue_in_ready),
      .fifo_in_data  (prs_enc_job),
      .fifo_out_valid(cmd_enc_valid),
      .fifo_out_ready(enc_cmd_ready),
      .fifo_out_data (enc_queue_out),
      .fifo_count    (enc_queue_count)
  );

  assign cmd_enc_job  = {{BGN_PAGE_W{1'b0}}, enc_queue_out};

  assign cmd_busy     = |trk_active;
  assign cmd_cpl_fire = cpq_free_valid;

endmodule
