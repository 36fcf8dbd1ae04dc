// Read-page pool, per-page job records and the hard job queue.
module bgn_cmd_pool (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        prs_start,
    input  wire [48:0] prs_start_job,
    output wire        pool_avail,
    output wire [ 2:0] pool_alloc_page,
    output wire [ 3:0] pool_free_count,
    input  wire        prs_page_free_valid,
    input  wire [ 2:0] prs_page_free_idx,
    input  wire        hdd_pg_free_valid,
    input  wire [ 2:0] hdd_pg_free_idx,
    input  wire        syn_page_valid,
    input  wire [ 2:0] syn_page_idx,
    input  wire        syn_page_zero,
    input  wire        syn_page_erased,
    output wire        cmd_hdd_valid,
    input  wire        hdd_cmd_ready,
    output wire [51:0] cmd_hdd_job,
    output wire        cmd_hdd_zero,
    output wire        cmd_hdd_erased
);

  `include "bgn_defs.vh"

  localparam integer RECORD_W = BGN_JOB_PAGE_LSB;  // descriptor without its page
  localparam integer QUEUE_W = BGN_JOB_W + 2;  // {erased, zero, descriptor}

  reg [BGN_PAGES-1:0] pool_free_q;
  reg [RECORD_W-1:0] pool_record_q[0:BGN_PAGES-1];
  reg [BGN_PAGE_W-1:0] pool_first_free;
  reg [3:0] pool_count;

  // The queue holds at most one entry per page, so it never refuses a push.
  /* verilator lint_off UNUSEDSIGNAL */
  wire pool_queue_in_ready;
  wire [BGN_PAGE_W:0] pool_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QUEUE_W-1:0] pool_queue_out;

  integer page_index;

  wire [BGN_PAGES-1:0] pool_release = ({{(BGN_PAGES - 1) {1'b0}}, prs_page_free_valid} << prs_page_free_idx)
      | ({{(BGN_PAGES - 1) {1'b0}}, hdd_pg_free_valid} << hdd_pg_free_idx);
  wire [BGN_PAGES-1:0] pool_take = {{(BGN_PAGES - 1) {1'b0}}, prs_start} << pool_first_free;

  // ALLOCATION
  always @(*) begin
    pool_first_free = {BGN_PAGE_W{1'b0}};
    pool_count      = 4'd0;
    for (page_index = BGN_PAGES - 1; page_index >= 0; page_index = page_index - 1) begin
      if (pool_free_q[page_index]) begin
        pool_first_free = page_index[BGN_PAGE_W-1:0];
      end
      pool_count = pool_count + {3'd0, pool_free_q[page_index]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_free_q <= {BGN_PAGES{1'b1}};
    end else begin
      for (page_index = 0; page_index < BGN_PAGES; page_index = page_index + 1) begin
        if (pool_release[page_index]) begin
          pool_free_q[page_index] <= 1'b1;
        end else if (pool_take[page_index]) begin
          pool_free_q[page_index] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (prs_start) begin
      pool_record_q[pool_first_free] <= prs_start_job;
    end
  end

  // HARD JOB QUEUE
  bgn_fifo #(
      .WIDTH (QUEUE_W),
      .DEPTH (BGN_PAGES),
      .ADDR_W(BGN_PAGE_W)
  ) u_hard_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (syn_page_valid),
      .fifo_in_ready (pool_queue_in_ready),
      .fifo_in_data  ({syn_page_erased, syn_page_zero, syn_page_idx, pool_record_q[syn_page_idx]}),
      .fifo_out_valid(cmd_hdd_valid),
      .fifo_out_ready(hdd_cmd_ready),
      .fifo_out_data (pool_queue_out),
      .fifo_count    (pool_queue_count)
  );

  assign cmd_hdd_job     = pool_queue_out[BGN_JOB_W-1:0];
  assign cmd_hdd_zero    = pool_queue_out[BGN_JOB_W];
  assign cmd_hdd_erased  = pool_queue_out[BGN_JOB_W+1];
  assign pool_avail      = |pool_free_q;
  assign pool_alloc_page = pool_first_free;
  assign pool_free_count = pool_count;

endmodule
