// DRAM pass of the output path: AXI4 write bursts, responses and in-order completions.
`include "bgn_size.vh"

module bgn_dma_wr (
    input wire clk,
    input wire rst_n,
    // job from the CRC stage
    input wire wq_valid,
    output wire wq_ready,
    input wire wq_write,  // 1: CRC matched, write the slot to DRAM
    input wire [`BGN_SIZE_TAG_W-1:0] wq_tag,
    input wire [`BGN_SIZE_CPL_STATUS_W-1:0] wq_status,
    input wire [`BGN_SIZE_ITER_W-1:0] wq_iter,
    input wire [`BGN_SIZE_FLIP_W-1:0] wq_flips01,
    input wire [`BGN_SIZE_FLIP_W-1:0] wq_flips10,
    input wire wq_crc,  // completion carries the CRC flag
    input wire wq_slot,
    input wire [`BGN_SIZE_BUF_ADDR_W-1:0] wq_addr,  // buffer address in 32-byte units
    input wire [`BGN_SIZE_Z_W-1:0] wq_z,
    input wire [`BGN_SIZE_NB_W-1:0] wq_cols,
    input wire [`BGN_SIZE_BEATS_W-1:0] wq_beats,
    input wire [`BGN_SIZE_BYTES_W-1:0] wq_last_bytes,
    input wire wq_soft,  // soft path, the data is in a soft slot or a page
    input wire wq_hold,  // the job holds its slot
    input wire [`BGN_SIZE_PAGES-1:0] wq_pages,  // read pages released with the completion
    input wire [`BGN_SIZE_TAGS-1:0] cmd_kill_mask,
    input wire [`BGN_SIZE_TAGS-1:0] cmd_kill_timeout,
    // slot read port
    output wire wr_rd_en,
    output wire [`BGN_SIZE_COL_W-1:0] wr_rd_col,
    output wire wr_rd_slot,
    input wire [`BGN_SIZE_COL_BITS-1:0] wr_rd_data,
    input wire wr_rd_valid,
    output wire wr_start,
    output wire wr_soft_active,  // the slot reads go to the soft column reader
    output wire wr_busy,  // slot reads or beats in progress
    output wire [`BGN_SIZE_FAST_SLOTS-1:0] wr_release,  // per fast slot
    output wire [`BGN_SIZE_SOFT_SLOTS-1:0] wr_soft_release,  // per soft slot
    // AXI4 write channels
    output wire [`BGN_SIZE_AXI_ID_W-1:0] m_axi_awid,
    output wire [`BGN_SIZE_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [`BGN_SIZE_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire m_axi_awlock,
    output wire [3:0] m_axi_awcache,
    output wire [2:0] m_axi_awprot,
    output wire [3:0] m_axi_awqos,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [`BGN_SIZE_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`BGN_SIZE_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire [`BGN_SIZE_AXI_ID_W-1:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    // completions to the command unit
    output wire dma_cpl_valid,
    input wire cmd_dma_cpl_ready,
    output wire [`BGN_SIZE_CPL_W-1:0] dma_cpl_data,
    output wire wr_cpl_fast,  // the completion taken this cycle is a fast-path one
    output wire [`BGN_SIZE_PAGES-1:0] dma_pg_free_mask,
    output wire wr_idle
);

  `include "bgn_defs.vh"

  localparam integer BEAT_ADDR_W = BGN_BUF_ADDR_W;  // 35
  localparam integer LEN_W = BGN_AXI_LEN_W;
  localparam integer CNT_W = 5;  // 0..16
  localparam integer TRK_DEPTH = 16;
  localparam integer TRK_ADDR_W = 4;
  localparam integer TRK_W = BGN_TAG_W + BGN_CPL_STATUS_W + BGN_ITER_W + 2 * BGN_FLIP_W + 3 + BGN_PAGES;
  localparam [CNT_W-1:0] BURST_MAX = BGN_AXI_MAX_BEATS[CNT_W-1:0];

  localparam [2:0] AW_SIZE_32 = 3'd5;
  localparam [1:0] AW_BURST_INCR = 2'b01;
  localparam [3:0] AW_CACHE = 4'b0010;  // normal, non-cacheable, non-bufferable
  localparam [2:0] AW_PROT = 3'b000;

  reg  wr_alive_q;  // low until the first edge after reset
  wire gb_release;

  // JOB START
  wire trk_in_ready;
  wire gb_active;
  wire gb_busy;
  reg  aw_active_q;
  wire wq_killed = cmd_kill_mask[wq_tag];
  wire wq_do_write = wq_write && !wq_killed;
  wire wq_engine_free = !gb_active && !aw_active_q;

  assign wq_ready = trk_in_ready && (!wq_do_write || wq_engine_free);

  wire wq_fire = wq_valid && wq_ready;
  wire wq_start = wq_fire && wq_do_write;
  reg wr_slot_q;

  // A job killed before its first AW gives its slot back without writing. It can pass while
  // the gearbox finishes the other slot, so both releases may fall in one cycle.
  wire wq_drop = wq_fire && wq_write && wq_killed && wq_hold;
  reg wr_soft_q;
  reg wr_hold_q;
  wire wr_gb_release = gb_release && wr_hold_q;

  // Releases are selected rather than shifted, so an idle queue head never reaches the slot state
  wire [1:0] wq_slot_bit = wq_slot ? 2'b10 : 2'b01;
  wire [1:0] wr_slot_bit = wr_slot_q ? 2'b10 : 2'b01;

  assign wr_release = ((wq_drop && !wq_soft) ? wq_slot_bit : 2'b00)
      | ((wr_gb_release && !wr_soft_q) ? wr_slot_bit : 2'b00);
  assign wr_soft_release = ((wq_drop && wq_soft) ? wq_slot_bit : 2'b00)
      | ((wr_gb_release && wr_soft_q) ? wr_slot_bit : 2'b00);
  assign wr_rd_slot = wr_slot_q;
  assign wr_start = wq_start;
  assign wr_soft_active = wr_soft_q && gb_active;
  assign wr_busy = gb_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_slot_q <= 1'b0;
      wr_soft_q <= 1'b0;
      wr_hold_q <= 1'b0;
    end else if (wq_start) begin
      wr_slot_q <= wq_slot;
      wr_soft_q <= wq_soft;
      wr_hold_q <= wq_hold;
    end
  end

  // SLOT READ AND PACKING
  wire                      gb_out_valid;
  wire                      gb_out_ready;
  wire [BGN_AXI_DATA_W-1:0] gb_out_data;
  wire [   BGN_BYTES_W-1:0] gb_out_bytes;
  wire                      gb_out_first;
  wire                      gb_out_last;
  wire                      gb_out_burst_last;

  bgn_dma_gearbox u_gearbox (
      .clk              (clk),
      .rst_n            (rst_n),
      .gb_start         (wq_start),
      .gb_z             (wq_z),
      .gb_cols          (wq_cols),
      .gb_beats         (wq_beats),
      .gb_last_bytes    (wq_last_bytes),
      .gb_addr_lo       (wq_addr[3:0]),
      .gb_active        (gb_active),
      .gb_busy          (gb_busy),
      .gb_release       (gb_release),
      .gb_rd_en         (wr_rd_en),
      .gb_rd_col        (wr_rd_col),
      .gb_rd_data       (wr_rd_data),
      .gb_rd_valid      (wr_rd_valid),
      .gb_out_valid     (gb_out_valid),
      .gb_out_ready     (gb_out_ready),
      .gb_out_data      (gb_out_data),
      .gb_out_bytes     (gb_out_bytes),
      .gb_out_first     (gb_out_first),
      .gb_out_last      (gb_out_last),
      .gb_out_burst_last(gb_out_burst_last)
  );

  // BURST SPLITTING
  // A burst runs to the next 16-beat (512-byte) boundary or to the end of the job
  reg [BEAT_ADDR_W-1:0] aw_addr_q;
  reg [8-1:0] aw_left_q;
  reg awvalid_q;
  reg [BEAT_ADDR_W-1:0] awaddr_q;
  reg [LEN_W-1:0] awlen_q;
  wire burst_in_ready;

  wire [CNT_W-1:0] aw_to_boundary = BURST_MAX - {1'b0, aw_addr_q[3:0]};
  wire [CNT_W-1:0] aw_len = (aw_left_q < {3'd0, aw_to_boundary}) ? aw_left_q[CNT_W-1:0] :
      aw_to_boundary;
  wire aw_job_last = (aw_left_q == {3'd0, aw_len});
  wire aw_fire = awvalid_q && m_axi_awready;
  wire aw_load = aw_active_q && (!awvalid_q || m_axi_awready) && burst_in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_active_q <= 1'b0;
      aw_addr_q   <= {BEAT_ADDR_W{1'b0}};
      aw_left_q   <= 8'd0;
      awvalid_q   <= 1'b0;
      awaddr_q    <= {BEAT_ADDR_W{1'b0}};
      awlen_q     <= {LEN_W{1'b0}};
    end else begin
      if (wq_start) begin
        aw_active_q <= 1'b1;
        aw_addr_q   <= wq_addr;
        aw_left_q   <= wq_beats;
      end else if (aw_load) begin
        aw_addr_q <= aw_addr_q + {{(BEAT_ADDR_W - CNT_W) {1'b0}}, aw_len};
        aw_left_q <= aw_left_q - {3'd0, aw_len};
        if (aw_job_last) begin
          aw_active_q <= 1'b0;
        end
      end

      if (aw_load) begin
        awvalid_q <= 1'b1;
        awaddr_q  <= aw_addr_q;
        awlen_q   <= {3'd0, aw_len - 5'd1};
      end else if (aw_fire) begin
        awvalid_q <= 1'b0;
      end
    end
  end

  assign m_axi_awid    = BGN_AXI_WR_ID[3:0];
  assign m_axi_awaddr  = {awaddr_q, 5'd0};
  assign m_axi_awlen   = awlen_q;
  assign m_axi_awsize  = AW_SIZE_32;
  assign m_axi_awburst = AW_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = AW_CACHE;
  assign m_axi_awprot  = AW_PROT;
  assign m_axi_awqos   = 4'd0;
  assign m_axi_awvalid = awvalid_q;

  // OUTSTANDING BURSTS
  // A burst is counted from the cycle its AW is raised, so the limit holds before the handshake
  wire       b_take;
  wire       burst_out_valid;
  wire       burst_out_last;
  wire [4:0] burst_count;

  bgn_fifo #(
      .WIDTH (1),
      .DEPTH (BGN_AXI_OUTSTANDING),
      .ADDR_W(4)
  ) u_burst_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (aw_load),
      .fifo_in_ready (burst_in_ready),
      .fifo_in_data  (aw_job_last),
      .fifo_out_valid(burst_out_valid),
      .fifo_out_ready(b_take),
      .fifo_out_data (burst_out_last),
      .fifo_count    (burst_count)
  );

  // W CHANNEL
  // W beats of a burst leave only after its AW handshake
  reg  [CNT_W-1:0] w_credit_q;
  wire             w_open = (w_credit_q != {CNT_W{1'b0}});
  wire             w_fire = m_axi_wvalid && m_axi_wready;
  wire             w_burst_done = w_fire && m_axi_wlast;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_credit_q <= {CNT_W{1'b0}};
    end else begin
      w_credit_q <= w_credit_q + {{(CNT_W - 1) {1'b0}}, aw_fire} - {{(CNT_W - 1) {1'b0}}, w_burst_done};
    end
  end

  reg [BGN_AXI_STRB_W-1:0] w_strb;
  integer s;
  always @(*) begin
    for (s = 0; s < BGN_AXI_STRB_W; s = s + 1) begin
      w_strb[s] = (s < gb_out_bytes);
    end
  end

  assign m_axi_wvalid = gb_out_valid && w_open;
  assign gb_out_ready = m_axi_wready && w_open;
  assign m_axi_wdata  = gb_out_data;
  assign m_axi_wstrb  = w_strb;
  assign m_axi_wlast  = gb_out_burst_last;

  // WRITE RESPONSES
  // A B beat answers the oldest burst only when it carries the write ID and that burst's last W
  // beat has been accepted. Any other beat is accepted and dropped, because it has no burst to
  // answer and must not move a job towards its completion.
  reg  [CNT_W-1:0] b_owed_q;  // bursts with WLAST accepted and no response yet
  reg              b_error_q;  // an error response so far in the job at the head of the responses
  wire             b_fire = m_axi_bvalid && m_axi_bready;
  wire             b_ours = (m_axi_bid == BGN_AXI_WR_ID[BGN_AXI_ID_W-1:0]);
  wire             b_owed = (b_owed_q != {CNT_W{1'b0}});
  wire             b_error = m_axi_bresp[1];  // SLVERR or DECERR
  wire             b_job_done = b_take && burst_out_last;

  assign b_take = b_fire && b_ours && b_owed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_alive_q <= 1'b0;
      b_owed_q   <= {CNT_W{1'b0}};
      b_error_q  <= 1'b0;
    end else begin
      wr_alive_q <= 1'b1;
      b_owed_q <= b_owed_q + {{(CNT_W - 1) {1'b0}}, w_burst_done} - {{(CNT_W - 1) {1'b0}}, b_take};
      if (b_job_done) begin
        b_error_q <= 1'b0;
      end else if (b_take && b_error) begin
        b_error_q <= 1'b1;
      end
    end
  end

  assign m_axi_bready = wr_alive_q;

  // COMPLETION ORDER
  wire [TRK_W-1:0] trk_in = {
    wq_pages, wq_soft, wq_do_write, wq_crc, wq_flips10, wq_flips01, wq_iter, wq_status, wq_tag
  };
  wire [TRK_W-1:0] trk_out;
  wire trk_valid;
  wire [4:0] trk_count;
  wire cpl_take;

  bgn_fifo #(
      .WIDTH (TRK_W),
      .DEPTH (TRK_DEPTH),
      .ADDR_W(TRK_ADDR_W)
  ) u_trk_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (wq_fire),
      .fifo_in_ready (trk_in_ready),
      .fifo_in_data  (trk_in),
      .fifo_out_valid(trk_valid),
      .fifo_out_ready(cpl_take),
      .fifo_out_data (trk_out),
      .fifo_count    (trk_count)
  );

  wire [BGN_TAG_W-1:0] trk_tag = trk_out[BGN_TAG_W-1:0];
  wire [BGN_CPL_STATUS_W-1:0] trk_status = trk_out[BGN_TAG_W+:BGN_CPL_STATUS_W];
  wire [BGN_ITER_W-1:0] trk_iter = trk_out[BGN_TAG_W+BGN_CPL_STATUS_W+:BGN_ITER_W];
  wire [BGN_FLIP_W-1:0] trk_flips01 = trk_out[BGN_TAG_W+BGN_CPL_STATUS_W+BGN_ITER_W+:BGN_FLIP_W];
  wire [BGN_FLIP_W-1:0] trk_flips10 = trk_out[BGN_TAG_W+BGN_CPL_STATUS_W+BGN_ITER_W+BGN_FLIP_W+:BGN_FLIP_W];
  localparam integer TRK_CRC_BIT = BGN_TAG_W + BGN_CPL_STATUS_W + BGN_ITER_W + 2 * BGN_FLIP_W;
  wire trk_crc = trk_out[TRK_CRC_BIT];
  wire trk_bursts = trk_out[TRK_CRC_BIT+1];
  wire trk_soft = trk_out[TRK_CRC_BIT+2];
  wire [BGN_PAGES-1:0] trk_pages = trk_out[TRK_CRC_BIT+3+:BGN_PAGES];

  // Jobs whose last response is in and whose completion is not yet formed
  wire done_out_valid;
  wire done_out_error;
  wire done_in_ready;
  wire [4:0] done_count;

  bgn_fifo #(
      .WIDTH (1),
      .DEPTH (TRK_DEPTH),
      .ADDR_W(TRK_ADDR_W)
  ) u_done_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (b_job_done),
      .fifo_in_ready (done_in_ready),
      .fifo_in_data  (b_error_q || b_error),
      .fifo_out_valid(done_out_valid),
      .fifo_out_ready(cpl_take && trk_bursts),
      .fifo_out_data (done_out_error),
      .fifo_count    (done_count)
  );

  // COMPLETION WORD
  // The word is offered straight from the head of the order queue, so the kill mark is read in the
  // cycles it is offered. The command unit ignores aborts of a tag whose completion is offered, so
  // the word cannot change while it waits.
  wire cpl_valid = trk_valid && (!trk_bursts || done_out_valid);
  assign cpl_take = cpl_valid && cmd_dma_cpl_ready;

  // A kill mark overrides everything, a response error overrides success
  wire trk_killed = cmd_kill_mask[trk_tag];
  wire trk_timeout = cmd_kill_timeout[trk_tag];
  reg [BGN_CPL_STATUS_W-1:0] cpl_status;
  always @(*) begin
    if (trk_killed) begin
      cpl_status = trk_timeout ? BGN_ST_TIMEOUT : BGN_ST_ABORTED;
    end else if (trk_bursts) begin
      cpl_status = done_out_error ? BGN_ST_DMA_ERROR : trk_soft ? BGN_ST_OK_SOFT : BGN_ST_OK_FAST;
    end else begin
      cpl_status = trk_status;
    end
  end

  wire cpl_ok = (cpl_status == BGN_ST_OK_FAST) || (cpl_status == BGN_ST_OK_SOFT);
  reg [BGN_CPL_W-1:0] cpl_word;
  always @(*) begin
    cpl_word = {BGN_CPL_W{1'b0}};
    cpl_word[BGN_CPL_TAG_LSB+:BGN_TAG_W] = trk_tag;
    cpl_word[BGN_CPL_STATUS_LSB+:BGN_CPL_STATUS_W] = cpl_status;
    cpl_word[BGN_CPL_PATH_LSB+:BGN_CPL_PATH_W] = trk_soft ? BGN_PATH_SOFT : BGN_PATH_FAST;
    cpl_word[BGN_CPL_CRC_BIT] = trk_crc && !trk_killed;
    cpl_word[BGN_CPL_ITER_LSB+:BGN_ITER_W] = trk_killed ? {BGN_ITER_W{1'b0}} : trk_iter;
    cpl_word[BGN_CPL_F01_LSB+:BGN_FLIP_W] = cpl_ok ? trk_flips01 : {BGN_FLIP_W{1'b0}};
    cpl_word[BGN_CPL_F10_LSB+:BGN_FLIP_W] = cpl_ok ? trk_flips10 : {BGN_FLIP_W{1'b0}};
  end

  assign dma_cpl_valid = cpl_valid;
  assign dma_cpl_data = cpl_word;
  assign wr_cpl_fast = cpl_take && !trk_soft;
  assign dma_pg_free_mask = trk_pages & {BGN_PAGES{cpl_take}};

  assign wr_idle = !aw_active_q && !awvalid_q && !w_open && (burst_count == 5'd0) && !gb_busy &&
      (trk_count == 5'd0);

  wire wr_unused = ^{m_axi_bresp[0], burst_out_valid, gb_out_first, gb_out_last, done_in_ready, done_count};

endmodule
