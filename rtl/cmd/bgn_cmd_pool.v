// Read-page pool, per-page job records, the hard and soft job queues and the fallback hand-over.
`include "bgn_size.vh"

module bgn_cmd_pool (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              prs_start,
    input  wire [`BGN_SIZE_JOB_PAGE_LSB-1:0] prs_start_job,
    input  wire                              prs_take,
    output wire [      `BGN_SIZE_PAGE_W-1:0] pool_alloc_page,
    output wire [        `BGN_SIZE_PAGE_W:0] pool_free_count,
    input  wire [       `BGN_SIZE_PAGES-1:0] prs_page_free_mask,
    input  wire                              prs_hard_done,
    input  wire [      `BGN_SIZE_PAGE_W-1:0] prs_hard_page,
    input  wire                              prs_loaded,
    input  wire [    3*`BGN_SIZE_PAGE_W-1:0] prs_loaded_pages,
    input  wire                              hdd_pg_free_valid,
    input  wire [      `BGN_SIZE_PAGE_W-1:0] hdd_pg_free_idx,
    input  wire                              syn_page_valid,
    input  wire [      `BGN_SIZE_PAGE_W-1:0] syn_page_idx,
    input  wire                              syn_page_zero,
    input  wire                              syn_page_erased,
    input  wire                              reg_fallback_en,
    output wire                              cmd_hdd_valid,
    input  wire                              hdd_cmd_ready,
    output wire [       `BGN_SIZE_JOB_W-1:0] cmd_hdd_job,
    output wire                              cmd_hdd_zero,
    output wire                              cmd_hdd_erased,
    output wire                              cmd_sch_valid,
    input  wire                              sch_cmd_ready,
    output wire [      `BGN_SIZE_SJOB_W-1:0] cmd_sch_job,
    output wire [        `BGN_SIZE_TAGS-1:0] cmd_fallback_mask,
    input  wire                              dma_fast_end_valid,
    input  wire [       `BGN_SIZE_TAG_W-1:0] dma_fast_end_tag,
    input  wire                              dma_fast_end_fallback,
    input  wire [       `BGN_SIZE_PAGES-1:0] dma_pg_free_mask
);

  `include "bgn_defs.vh"

  localparam integer RECORD_W = BGN_JOB_PAGE_LSB;  // descriptor without its page
  localparam integer QUEUE_W = BGN_JOB_W + 2;  // {erased, zero, descriptor}
  localparam integer LOAD_DELAY = 3;  // beat to page write, through the gearbox
  localparam [BGN_PAGES-1:0] PAGE_ONE = {{(BGN_PAGES - 1) {1'b0}}, 1'b1};

  // PAGE STATE
  reg [BGN_PAGES-1:0] pool_free_q;
  reg [RECORD_W-1:0] pool_record_q[0:BGN_PAGES-1];
  reg [BGN_PAGES-1:0] pool_zero_q;
  reg [BGN_PAGES-1:0] pool_erased_q;
  reg [BGN_PAGES-1:0] pool_syn_pend_q;  // hard plane complete, syndrome answer due
  reg [BGN_PAGES-1:0] pool_drop_q;  // frame failed, release at the syndrome answer
  reg [BGN_PAGES-1:0] pool_syn_seen_q;  // soft job's hard plane answered
  reg [BGN_PAGES-1:0] pool_loaded_q;  // soft job's three planes written
  reg [BGN_PAGES-1:0] pool_held_q;  // fast path done with it, outcome not yet known
  reg [BGN_PAGES-1:0] pool_ready_q;  // waiting for the soft queue
  reg [BGN_PAGES-1:0] pool_older_q[0:BGN_PAGES-1];  // pages that turned ready before this one
  reg [BGN_PAGE_W-1:0] pool_page_a_q[0:BGN_PAGES-1];
  reg [BGN_PAGE_W-1:0] pool_page_b_q[0:BGN_PAGES-1];
  reg [BGN_TAGS-1:0] pool_fallback_q;

  reg [BGN_PAGE_W-1:0] pool_first_free;
  reg [BGN_PAGE_W:0] pool_count;
  reg [BGN_PAGE_W-1:0] pool_first_ready;

  // LOAD EVENT DELAY
  reg [LOAD_DELAY-1:0] pool_load_pipe_q;
  reg [3*BGN_PAGE_W-1:0] pool_load_pages_q[0:LOAD_DELAY-1];

  integer load_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_load_pipe_q <= {LOAD_DELAY{1'b0}};
      for (load_index = 0; load_index < LOAD_DELAY; load_index = load_index + 1) begin
        pool_load_pages_q[load_index] <= {(3 * BGN_PAGE_W) {1'b0}};
      end
    end else begin
      pool_load_pipe_q     <= {pool_load_pipe_q[LOAD_DELAY-2:0], prs_loaded};
      pool_load_pages_q[0] <= prs_loaded_pages;
      for (load_index = 1; load_index < LOAD_DELAY; load_index = load_index + 1) begin
        pool_load_pages_q[load_index] <= pool_load_pages_q[load_index-1];
      end
    end
  end

  wire load_valid = pool_load_pipe_q[LOAD_DELAY-1];
  wire [BGN_PAGE_W-1:0] load_hard = pool_load_pages_q[LOAD_DELAY-1][0+:BGN_PAGE_W];
  wire [BGN_PAGE_W-1:0] load_page_a = pool_load_pages_q[LOAD_DELAY-1][BGN_PAGE_W+:BGN_PAGE_W];
  wire [BGN_PAGE_W-1:0] load_page_b = pool_load_pages_q[LOAD_DELAY-1][2*BGN_PAGE_W+:BGN_PAGE_W];

  // EVENTS PER PAGE
  wire [BGN_PAGES-1:0] ev_take = {{(BGN_PAGES - 1) {1'b0}}, prs_take} << pool_first_free;
  wire [BGN_PAGES-1:0] ev_start = {{(BGN_PAGES - 1) {1'b0}}, prs_start} << pool_first_free;
  wire [BGN_PAGES-1:0] ev_syn = {{(BGN_PAGES - 1) {1'b0}}, syn_page_valid} << syn_page_idx;
  wire [BGN_PAGES-1:0] ev_hdd_free = {{(BGN_PAGES - 1) {1'b0}}, hdd_pg_free_valid} << hdd_pg_free_idx;
  wire [BGN_PAGES-1:0] ev_hard_done = {{(BGN_PAGES - 1) {1'b0}}, prs_hard_done} << prs_hard_page;
  wire [BGN_PAGES-1:0] ev_loaded = {{(BGN_PAGES - 1) {1'b0}}, load_valid} << load_hard;
  wire [BGN_PAGES-1:0] ev_push = {{(BGN_PAGES - 1) {1'b0}}, (pool_ready_q != {BGN_PAGES{1'b0}})}
      << pool_first_ready;

  reg [BGN_PAGES-1:0] rec_soft;
  reg [BGN_PAGES-1:0] rec_fallback_tag;
  reg [BGN_PAGES-1:0] rec_end;

  integer rec_index;

  always @(*) begin
    for (rec_index = 0; rec_index < BGN_PAGES; rec_index = rec_index + 1) begin
      rec_soft[rec_index] = (pool_record_q[rec_index][BGN_JOB_KIND_LSB+:BGN_JOB_KIND_W]
          == BGN_KIND_SOFT);
      rec_fallback_tag[rec_index] =
          pool_fallback_q[pool_record_q[rec_index][BGN_JOB_TAG_LSB+:BGN_TAG_W]];
      rec_end[rec_index] = dma_fast_end_valid && pool_held_q[rec_index]
          && (pool_record_q[rec_index][BGN_JOB_TAG_LSB+:BGN_TAG_W] == dma_fast_end_tag);
    end
  end

  // A page freed by a failed frame waits for the syndrome answer of its hard
  // plane, so the answer can never land on the page's next job.
  wire [BGN_PAGES-1:0] ev_defer = prs_page_free_mask & pool_syn_pend_q & ~ev_syn;
  wire [BGN_PAGES-1:0] ev_hold = ev_hdd_free & rec_fallback_tag;
  wire [BGN_PAGES-1:0] ev_handover = rec_end & {BGN_PAGES{dma_fast_end_fallback}};

  wire [BGN_PAGES-1:0] pool_release = (prs_page_free_mask & ~ev_defer) | (ev_syn & pool_drop_q)
      | (ev_hdd_free & ~ev_hold) | (rec_end & ~ev_handover) | dma_pg_free_mask;

  wire [BGN_PAGES-1:0] ev_ready = (ev_syn & rec_soft & ~pool_drop_q & (pool_loaded_q | ev_loaded))
      | (ev_loaded & (pool_syn_seen_q | ev_syn)) | ev_handover;

  // ALLOCATION AND SOFT PICK
  // A soft job and a hand-over can turn ready in the same cycle, and only one page enters the
  // soft queue per cycle. The oldest waiting page goes first, so that a fallback that waited
  // behind a soft job is not passed by the next hand-over.
  integer pick_index;
  integer oldest_index;
  reg [BGN_PAGES-1:0] pick_oldest;

  always @(*) begin
    for (oldest_index = 0; oldest_index < BGN_PAGES; oldest_index = oldest_index + 1) begin
      pick_oldest[oldest_index] = pool_ready_q[oldest_index]
          && ((pool_older_q[oldest_index] & pool_ready_q) == {BGN_PAGES{1'b0}});
    end
  end

  always @(*) begin
    pool_first_free  = {BGN_PAGE_W{1'b0}};
    pool_first_ready = {BGN_PAGE_W{1'b0}};
    pool_count       = 4'd0;
    for (pick_index = BGN_PAGES - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (pool_free_q[pick_index]) begin
        pool_first_free = pick_index[BGN_PAGE_W-1:0];
      end
      if (pick_oldest[pick_index]) begin
        pool_first_ready = pick_index[BGN_PAGE_W-1:0];
      end
      pool_count = pool_count + {3'd0, pool_free_q[pick_index]};
    end
  end

  // READY ORDER
  // Pages that turn ready in one cycle are ordered by page number. A page that turns ready
  // again is taken out of every other page's older set.
  integer age_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (age_index = 0; age_index < BGN_PAGES; age_index = age_index + 1) begin
        pool_older_q[age_index] <= {BGN_PAGES{1'b0}};
      end
    end else begin
      for (age_index = 0; age_index < BGN_PAGES; age_index = age_index + 1) begin
        if (ev_ready[age_index]) begin
          pool_older_q[age_index] <= ((pool_ready_q & ~ev_push)
              | (ev_ready & ~({BGN_PAGES{1'b1}} << age_index))) & ~(PAGE_ONE << age_index);
        end else begin
          pool_older_q[age_index] <= pool_older_q[age_index] & ~ev_ready;
        end
      end
    end
  end

  // PAGE STATE UPDATE
  integer state_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_free_q     <= {BGN_PAGES{1'b1}};
      pool_zero_q     <= {BGN_PAGES{1'b0}};
      pool_erased_q   <= {BGN_PAGES{1'b0}};
      pool_syn_pend_q <= {BGN_PAGES{1'b0}};
      pool_drop_q     <= {BGN_PAGES{1'b0}};
      pool_syn_seen_q <= {BGN_PAGES{1'b0}};
      pool_loaded_q   <= {BGN_PAGES{1'b0}};
      pool_held_q     <= {BGN_PAGES{1'b0}};
      pool_ready_q    <= {BGN_PAGES{1'b0}};
      for (state_index = 0; state_index < BGN_PAGES; state_index = state_index + 1) begin
        pool_page_a_q[state_index] <= {BGN_PAGE_W{1'b0}};
        pool_page_b_q[state_index] <= {BGN_PAGE_W{1'b0}};
      end
    end else begin
      for (state_index = 0; state_index < BGN_PAGES; state_index = state_index + 1) begin
        if (pool_release[state_index]) begin
          pool_free_q[state_index] <= 1'b1;
        end else if (ev_take[state_index]) begin
          pool_free_q[state_index] <= 1'b0;
        end

        if (ev_take[state_index]) begin
          pool_syn_pend_q[state_index] <= 1'b0;
          pool_drop_q[state_index]     <= 1'b0;
          pool_syn_seen_q[state_index] <= 1'b0;
          pool_loaded_q[state_index]   <= 1'b0;
          pool_held_q[state_index]     <= 1'b0;
          pool_ready_q[state_index]    <= 1'b0;
        end else begin
          if (ev_hard_done[state_index]) begin
            pool_syn_pend_q[state_index] <= 1'b1;
          end else if (ev_syn[state_index]) begin
            pool_syn_pend_q[state_index] <= 1'b0;
          end
          if (ev_defer[state_index]) begin
            pool_drop_q[state_index] <= 1'b1;
          end else if (ev_syn[state_index]) begin
            pool_drop_q[state_index] <= 1'b0;
          end
          if (ev_syn[state_index] && rec_soft[state_index]) begin
            pool_syn_seen_q[state_index] <= 1'b1;
          end
          if (ev_loaded[state_index]) begin
            pool_loaded_q[state_index] <= 1'b1;
          end
          if (ev_hold[state_index]) begin
            pool_held_q[state_index] <= 1'b1;
          end else if (rec_end[state_index]) begin
            pool_held_q[state_index] <= 1'b0;
          end
          if (ev_ready[state_index]) begin
            pool_ready_q[state_index] <= 1'b1;
          end else if (ev_push[state_index]) begin
            pool_ready_q[state_index] <= 1'b0;
          end
        end

        if (ev_syn[state_index]) begin
          pool_zero_q[state_index]   <= syn_page_zero;
          pool_erased_q[state_index] <= syn_page_erased;
        end

        // Fallback jobs name their own page as pages A and B, so a scheduler
        // read of the unused planes stays on a page the job owns.
        if (ev_handover[state_index]) begin
          pool_page_a_q[state_index] <= state_index[BGN_PAGE_W-1:0];
          pool_page_b_q[state_index] <= state_index[BGN_PAGE_W-1:0];
        end else if (ev_loaded[state_index]) begin
          pool_page_a_q[state_index] <= load_page_a;
          pool_page_b_q[state_index] <= load_page_b;
        end
      end
    end
  end

  integer record_index;

  always @(posedge clk) begin
    for (record_index = 0; record_index < BGN_PAGES; record_index = record_index + 1) begin
      if (ev_start[record_index]) begin
        pool_record_q[record_index] <= prs_start_job;
      end else if (ev_handover[record_index]) begin
        pool_record_q[record_index][BGN_JOB_KIND_LSB+:BGN_JOB_KIND_W] <= BGN_KIND_FALLBACK;
      end
    end
  end

  // HARD JOB QUEUE
  // Each queue holds at most one entry per page, so neither refuses a push.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  hard_queue_in_ready;
  wire [  BGN_PAGE_W:0] hard_queue_count;
  wire                  soft_queue_in_ready;
  wire [  BGN_PAGE_W:0] soft_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   QUEUE_W-1:0] hard_queue_out;
  wire [BGN_PAGE_W-1:0] soft_queue_out;
  wire                  hard_push = syn_page_valid && !rec_soft[syn_page_idx];
  wire                  hdd_fire = cmd_hdd_valid && hdd_cmd_ready;

  bgn_fifo #(
      .WIDTH (QUEUE_W),
      .DEPTH (BGN_PAGES),
      .ADDR_W(BGN_PAGE_W)
  ) u_hard_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (hard_push),
      .fifo_in_ready (hard_queue_in_ready),
      .fifo_in_data  ({syn_page_erased, syn_page_zero, syn_page_idx, pool_record_q[syn_page_idx]}),
      .fifo_out_valid(cmd_hdd_valid),
      .fifo_out_ready(hdd_cmd_ready),
      .fifo_out_data (hard_queue_out),
      .fifo_count    (hard_queue_count)
  );

  assign cmd_hdd_job    = hard_queue_out[BGN_JOB_W-1:0];
  assign cmd_hdd_zero   = hard_queue_out[BGN_JOB_W];
  assign cmd_hdd_erased = hard_queue_out[BGN_JOB_W+1];

  // FALLBACK PER TAG
  // The dispatch sample wins over an end of the same tag
  wire [BGN_TAG_W-1:0] hdd_tag = cmd_hdd_job[BGN_JOB_TAG_LSB+:BGN_TAG_W];
  wire [BGN_TAGS-1:0] fallback_sample = {{(BGN_TAGS - 1) {1'b0}}, hdd_fire} << hdd_tag;
  wire [BGN_TAGS-1:0] fallback_end = {{(BGN_TAGS - 1) {1'b0}}, dma_fast_end_valid}
      << dma_fast_end_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_fallback_q <= {BGN_TAGS{1'b0}};
    end else begin
      pool_fallback_q <= (pool_fallback_q & ~(fallback_sample | fallback_end))
          | (fallback_sample & {BGN_TAGS{reg_fallback_en}});
    end
  end

  // SOFT JOB QUEUE
  bgn_fifo #(
      .WIDTH (BGN_PAGE_W),
      .DEPTH (BGN_PAGES),
      .ADDR_W(BGN_PAGE_W)
  ) u_soft_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (pool_ready_q != {BGN_PAGES{1'b0}}),
      .fifo_in_ready (soft_queue_in_ready),
      .fifo_in_data  (pool_first_ready),
      .fifo_out_valid(cmd_sch_valid),
      .fifo_out_ready(sch_cmd_ready),
      .fifo_out_data (soft_queue_out),
      .fifo_count    (soft_queue_count)
  );

  wire [RECORD_W-1:0] soft_record = pool_record_q[soft_queue_out];
  wire soft_is_soft = (soft_record[BGN_JOB_KIND_LSB+:BGN_JOB_KIND_W] == BGN_KIND_SOFT);

  assign cmd_sch_job = {
    soft_is_soft && pool_erased_q[soft_queue_out],
    pool_zero_q[soft_queue_out],
    pool_page_b_q[soft_queue_out],
    pool_page_a_q[soft_queue_out],
    soft_queue_out,
    soft_record
  };

  assign cmd_fallback_mask = pool_fallback_q;
  assign pool_alloc_page = pool_first_free;
  assign pool_free_count = pool_count;

endmodule
