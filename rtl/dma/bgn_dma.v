// Output path: fast and soft output slots, CRC pass, DRAM writes, completions and the encoder's reads.
`include "bgn_size.vh"

module bgn_dma (
    input  wire                            clk,
    input  wire                            rst_n,
    // fast slot writes from the decoder
    input  wire                            hdd_slot_wr_en,
    input  wire                            hdd_slot_wr_slot,
    input  wire [     `BGN_SIZE_COL_W-1:0] hdd_slot_wr_col,
    input  wire [  `BGN_SIZE_COL_BITS-1:0] hdd_slot_wr_data,
    output wire [`BGN_SIZE_FAST_SLOTS-1:0] dma_slot_free,
    input  wire [`BGN_SIZE_FAST_SLOTS-1:0] hdd_slot_claim,         // one-hot pulse
    // results from the decoder
    input  wire                            hdd_res_valid,
    output wire                            dma_res_ready,
    input  wire [     `BGN_SIZE_RES_W-1:0] hdd_res_data,
    // soft slot writes and results from the scheduler
    input  wire [     `BGN_SIZE_LANES-1:0] sch_slot_wr_en,
    input  wire                            sch_slot_wr_slot,
    input  wire [  `BGN_SIZE_ROW_ADDR-1:0] sch_slot_wr_addr,
    input  wire [  `BGN_SIZE_ROW_BITS-1:0] sch_slot_wr_data,
    output wire [`BGN_SIZE_SOFT_SLOTS-1:0] dma_soft_slot_free,
    input  wire [`BGN_SIZE_SOFT_SLOTS-1:0] sch_soft_slot_claim,    // one-hot pulse
    input  wire                            sch_res_valid,
    output wire                            dma_sres_ready,
    input  wire [    `BGN_SIZE_SRES_W-1:0] sch_res_data,
    // hard-plane reads from the read pages
    output wire                            dma_pg_rd_en,
    output wire [    `BGN_SIZE_PAGE_W-1:0] dma_pg_rd_page,
    output wire [     `BGN_SIZE_COL_W-1:0] dma_pg_rd_col,
    input  wire [  `BGN_SIZE_COL_BITS-1:0] cmd_dma_pg_rd_data,
    // fast-path outcome and page release
    input  wire [      `BGN_SIZE_TAGS-1:0] cmd_fallback_mask,
    output wire                            dma_fast_end_valid,
    output wire [     `BGN_SIZE_TAG_W-1:0] dma_fast_end_tag,
    output wire                            dma_fast_end_fallback,
    output wire [     `BGN_SIZE_PAGES-1:0] dma_pg_free_mask,
    // code geometry
    input  wire [ `BGN_SIZE_Z_TABLE_W-1:0] reg_code_z,
    input  wire [`BGN_SIZE_NB_TABLE_W-1:0] reg_code_nb,
    // abort and timeout marks
    input  wire [      `BGN_SIZE_TAGS-1:0] cmd_kill_mask,
    input  wire [      `BGN_SIZE_TAGS-1:0] cmd_kill_timeout,
    // CRC check
    output wire                            syn_crc_in_valid,
    output wire [`BGN_SIZE_AXI_DATA_W-1:0] syn_crc_in_data,
    output wire [   `BGN_SIZE_BYTES_W-1:0] syn_crc_in_bytes,
    output wire                            syn_crc_in_first,
    output wire                            syn_crc_in_last,
    input  wire                            syn_crc_done,
    input  wire                            syn_crc_ok,
    // encoder reads
    input  wire                            enc_rd_req_valid,
    output wire                            dma_rd_req_ready,
    input  wire [`BGN_SIZE_BUF_ADDR_W-1:0] enc_rd_req_addr,
    input  wire [   `BGN_SIZE_BEATS_W-1:0] enc_rd_req_beats,
    output wire                            dma_rd_data_valid,
    input  wire                            enc_rd_data_ready,
    output wire [`BGN_SIZE_AXI_DATA_W-1:0] dma_rd_data,
    output wire                            dma_rd_data_err,
    // completions
    output wire                            dma_cpl_valid,
    input  wire                            cmd_dma_cpl_ready,
    output wire [     `BGN_SIZE_CPL_W-1:0] dma_cpl_data,
    output wire                            dma_idle,
    // AXI4 master
    output wire [  `BGN_SIZE_AXI_ID_W-1:0] m_axi_awid,
    output wire [`BGN_SIZE_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [ `BGN_SIZE_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [                     2:0] m_axi_awsize,
    output wire [                     1:0] m_axi_awburst,
    output wire                            m_axi_awlock,
    output wire [                     3:0] m_axi_awcache,
    output wire [                     2:0] m_axi_awprot,
    output wire [                     3:0] m_axi_awqos,
    output wire                            m_axi_awvalid,
    input  wire                            m_axi_awready,
    output wire [`BGN_SIZE_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`BGN_SIZE_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                            m_axi_wlast,
    output wire                            m_axi_wvalid,
    input  wire                            m_axi_wready,
    input  wire [  `BGN_SIZE_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                     1:0] m_axi_bresp,
    input  wire                            m_axi_bvalid,
    output wire                            m_axi_bready,
    output wire [  `BGN_SIZE_AXI_ID_W-1:0] m_axi_arid,
    output wire [`BGN_SIZE_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [ `BGN_SIZE_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [                     2:0] m_axi_arsize,
    output wire [                     1:0] m_axi_arburst,
    output wire                            m_axi_arlock,
    output wire [                     3:0] m_axi_arcache,
    output wire [                     2:0] m_axi_arprot,
    output wire [                     3:0] m_axi_arqos,
    output wire                            m_axi_arvalid,
    input  wire                            m_axi_arready,
    input  wire [  `BGN_SIZE_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`BGN_SIZE_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                     1:0] m_axi_rresp,
    input  wire                            m_axi_rlast,
    input  wire                            m_axi_rvalid,
    output wire                            m_axi_rready
);

  `include "bgn_defs.vh"

  localparam integer SLOTS = BGN_FAST_SLOTS;
  localparam integer COL_W = BGN_COL_BITS;
  localparam integer K_W = BGN_NB_W + BGN_Z_W;  // (Nb - 2) Z, full product
  localparam integer D_W = $clog2((BGN_NB_MAX - 2) * BGN_COL_BITS / 8 + 1);  // D, data bytes
  localparam integer BEATS_W = BGN_BEATS_W;
  localparam integer BEAT_ROUND = BGN_BEAT_BYTES - 1;
  localparam integer BYTES_W = BGN_BYTES_W;

  // Write queue entry fields
  localparam integer WQ_LAST_LSB = 0;
  localparam integer WQ_BEATS_LSB = WQ_LAST_LSB + BYTES_W;
  localparam integer WQ_COLS_LSB = WQ_BEATS_LSB + BEATS_W;
  localparam integer WQ_Z_LSB = WQ_COLS_LSB + BGN_NB_W;
  localparam integer WQ_ADDR_LSB = WQ_Z_LSB + BGN_Z_W;
  localparam integer WQ_SLOT_BIT = WQ_ADDR_LSB + BGN_BUF_ADDR_W;
  localparam integer WQ_TAG_LSB = WQ_SLOT_BIT + 1;
  localparam integer WQ_F10_LSB = WQ_TAG_LSB + BGN_TAG_W;
  localparam integer WQ_F01_LSB = WQ_F10_LSB + BGN_FLIP_W;
  localparam integer WQ_ITER_LSB = WQ_F01_LSB + BGN_FLIP_W;
  localparam integer WQ_STAT_LSB = WQ_ITER_LSB + BGN_ITER_W;
  localparam integer WQ_CRC_BIT = WQ_STAT_LSB + BGN_CPL_STATUS_W;
  localparam integer WQ_WRITE_BIT = WQ_CRC_BIT + 1;
  localparam integer WQ_SOFT_BIT = WQ_WRITE_BIT + 1;
  localparam integer WQ_SRC_BIT = WQ_SOFT_BIT + 1;
  localparam integer WQ_HOLD_BIT = WQ_SRC_BIT + 1;
  localparam integer WQ_PAGE_LSB = WQ_HOLD_BIT + 1;
  localparam integer WQ_PAGES_LSB = WQ_PAGE_LSB + BGN_PAGE_W;
  localparam integer WQ_W = WQ_PAGES_LSB + BGN_PAGES;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_GEOM = 3'd1;
  localparam [2:0] ST_SIZE = 3'd2;
  localparam [2:0] ST_CRC = 3'd3;
  localparam [2:0] ST_WAIT = 3'd4;
  localparam [2:0] ST_PUSH = 3'd5;
  localparam [2:0] ST_FLIP = 3'd6;  // parity columns, counted for flips only

  reg dma_alive_q;  // low until the first edge after reset

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_alive_q <= 1'b0;
    end else begin
      dma_alive_q <= 1'b1;
    end
  end

  // FAST RESULT QUEUE
  wire                 res_valid;
  wire                 res_pop;
  wire [BGN_RES_W-1:0] res_data;
  wire                 res_in_ready;
  wire [          1:0] res_count;

  bgn_fifo #(
      .WIDTH (BGN_RES_W),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_res_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (hdd_res_valid && dma_alive_q),
      .fifo_in_ready (res_in_ready),
      .fifo_in_data  (hdd_res_data),
      .fifo_out_valid(res_valid),
      .fifo_out_ready(res_pop),
      .fifo_out_data (res_data),
      .fifo_count    (res_count)
  );

  assign dma_res_ready = res_in_ready && dma_alive_q;

  wire [       BGN_TAG_W-1:0] res_tag = res_data[BGN_RES_TAG_LSB+:BGN_TAG_W];
  wire [  BGN_CODE_IDX_W-1:0] res_code = res_data[BGN_RES_CODE_LSB+:BGN_CODE_IDX_W];
  wire [  BGN_BUF_ADDR_W-1:0] res_addr = res_data[BGN_RES_ADDR_LSB+:BGN_BUF_ADDR_W];
  wire                        res_slot = res_data[BGN_RES_SLOT_BIT];
  wire                        res_has_data = res_data[BGN_RES_DATA_BIT];
  wire [BGN_CPL_STATUS_W-1:0] res_status = res_data[BGN_RES_STAT_LSB+:BGN_CPL_STATUS_W];
  wire [      BGN_ITER_W-1:0] res_iter = res_data[BGN_RES_ITER_LSB+:BGN_ITER_W];
  wire [      BGN_FLIP_W-1:0] res_flips01 = res_data[BGN_RES_F01_LSB+:BGN_FLIP_W];
  wire [      BGN_FLIP_W-1:0] res_flips10 = res_data[BGN_RES_F10_LSB+:BGN_FLIP_W];
  wire                        res_killed = cmd_kill_mask[res_tag];

  // SOFT RESULT QUEUE
  wire                        sres_valid;
  wire                        sres_pop;
  wire [      BGN_SRES_W-1:0] sres_data;
  wire                        sres_in_ready;
  wire [                 1:0] sres_count;

  bgn_fifo #(
      .WIDTH (BGN_SRES_W),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_sres_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (sch_res_valid && dma_alive_q),
      .fifo_in_ready (sres_in_ready),
      .fifo_in_data  (sch_res_data),
      .fifo_out_valid(sres_valid),
      .fifo_out_ready(sres_pop),
      .fifo_out_data (sres_data),
      .fifo_count    (sres_count)
  );

  assign dma_sres_ready = sres_in_ready && dma_alive_q;

  wire [BGN_TAG_W-1:0] sres_tag = sres_data[BGN_SRES_TAG_LSB+:BGN_TAG_W];
  wire [BGN_CODE_IDX_W-1:0] sres_code = sres_data[BGN_SRES_CODE_LSB+:BGN_CODE_IDX_W];
  wire [BGN_BUF_ADDR_W-1:0] sres_addr = sres_data[BGN_SRES_ADDR_LSB+:BGN_BUF_ADDR_W];
  wire sres_slot = sres_data[BGN_SRES_SLOT_BIT];
  wire sres_from_page = sres_data[BGN_SRES_SRC_BIT];
  wire [BGN_JOB_KIND_W-1:0] sres_kind = sres_data[BGN_SRES_KIND_LSB+:BGN_JOB_KIND_W];
  wire [BGN_CPL_STATUS_W-1:0] sres_status = sres_data[BGN_SRES_STAT_LSB+:BGN_CPL_STATUS_W];
  wire [BGN_ITER_W-1:0] sres_iter_raw = sres_data[BGN_SRES_ITER_LSB+:BGN_ITER_W];
  wire [BGN_PAGE_W-1:0] sres_page = sres_data[BGN_SRES_PAGE_LSB+:BGN_PAGE_W];
  wire [BGN_PAGE_W-1:0] sres_page_a = sres_data[BGN_SRES_PAGE_A_LSB+:BGN_PAGE_W];
  wire [BGN_PAGE_W-1:0] sres_page_b = sres_data[BGN_SRES_PAGE_B_LSB+:BGN_PAGE_W];
  wire sres_killed = cmd_kill_mask[sres_tag];
  wire sres_has_data = (sres_status == BGN_ST_OK_SOFT);
  wire sres_reads = sres_has_data && !sres_killed;

  // Iterations are kept only for the statuses that report them
  wire sres_iter_kept = sres_has_data || (sres_status == BGN_ST_REREAD)
      || (sres_status == BGN_ST_UNCORRECTABLE) || (sres_status == BGN_ST_DMA_ERROR);
  wire [BGN_ITER_W-1:0] sres_iter = sres_iter_kept ? sres_iter_raw : {BGN_ITER_W{1'b0}};

  wire [BGN_PAGES-1:0] sres_pages = ({{(BGN_PAGES - 1) {1'b0}}, 1'b1} << sres_page)
      | ({{(BGN_PAGES - 1) {1'b0}}, (sres_kind == BGN_KIND_SOFT)} << sres_page_a)
      | ({{(BGN_PAGES - 1) {1'b0}}, (sres_kind == BGN_KIND_SOFT)} << sres_page_b);

  // A result holds its slot when the decode ran. Results that end at dispatch
  // (erased, killed in the queue, or already a codeword) claimed none.
  wire [BGN_SOFT_SLOTS-1:0] sft_busy;
  wire [BGN_SOFT_SLOTS-1:0] sft_owned;
  wire sres_hold = !sres_from_page && (sres_status != BGN_ST_ERASED) && sft_busy[sres_slot]
      && !sft_owned[sres_slot];

  // CRC STAGE
  reg [2:0] crc_state_q;
  reg [BGN_Z_W-1:0] crc_z_q;
  reg [BGN_NB_W-1:0] crc_cols_q;
  reg [BGN_NB_W-1:0] crc_nb_q;
  reg [BGN_NB_W-1:0] crc_flip_col_q;
  reg [K_W-1:0] crc_k_q;
  reg [BGN_BEATS_W-1:0] crc_beats_q;
  reg [BGN_BYTES_W-1:0] crc_last_bytes_q;
  reg crc_ok_q;
  reg crc_done_q;
  reg crc_soft_q;  // the stage holds the soft result
  reg crc_soft_turn_q;  // the soft result wins the next tie
  wire wq_in_ready;
  wire [1:0] wq_count;
  wire crc_gb_busy;
  wire crc_gb_active;
  wire crc_gb_release;
  wire wr_busy;
  wire wr_cpl_fast;
  wire sft_idle;
  wire sft_col_valid;

  // SOURCE SELECT
  // Whole jobs take turns. A soft job that reads its slot starts only once the
  // DRAM stage holds no job, because both passes share one column reader.
  wire pick_soft = sres_valid && (!res_valid || crc_soft_turn_q);
  wire pick_fast = res_valid && !pick_soft;
  wire soft_may_start = !sres_reads || ((wq_count == 2'd0) && !wr_busy);
  wire at_idle = (crc_state_q == ST_IDLE);
  wire cur_soft = at_idle ? pick_soft : crc_soft_q;

  wire [BGN_TAG_W-1:0] cur_tag = cur_soft ? sres_tag : res_tag;
  wire [BGN_CODE_IDX_W-1:0] cur_code = cur_soft ? sres_code : res_code;
  wire cur_has_data = cur_soft ? sres_has_data : res_has_data;

  wire crc_bypass = at_idle && ((pick_fast && (!res_has_data || res_killed))
      || (pick_soft && !sres_reads));
  wire crc_begin = at_idle && ((pick_fast && res_has_data && !res_killed)
      || (pick_soft && sres_reads && soft_may_start));

  // A failed fast job whose tag had fallback enabled goes to the soft engine
  // instead of completing. The hand-over shares the outcome port with fast
  // completions, so it waits for a cycle without one.
  wire crc_at_push = crc_bypass || (crc_state_q == ST_PUSH);
  wire crc_handover = crc_at_push && !cur_soft && !res_killed && cmd_fallback_mask[res_tag]
      && (crc_bypass ? (res_status == BGN_ST_REREAD) : !crc_ok_q);
  wire crc_push = crc_at_push && (crc_handover ? !wr_cpl_fast : wq_in_ready);
  assign res_pop  = crc_push && !cur_soft;
  assign sres_pop = crc_push && cur_soft;

  wire [BGN_Z_W-1:0] res_z = reg_code_z[cur_code*BGN_Z_W+:BGN_Z_W];
  wire [BGN_NB_W-1:0] res_nb = reg_code_nb[cur_code*BGN_NB_W+:BGN_NB_W];

  // D = floor(6 K / 8) = floor(3 K / 4)
  wire [K_W+1:0] crc_three_k = {2'b00, crc_k_q} + {1'b0, crc_k_q, 1'b0};
  wire [D_W-1:0] crc_d = crc_three_k[D_W+1:2];
  wire [D_W-1:0] crc_d_round = crc_d + BEAT_ROUND[D_W-1:0];

  wire crc_flip_req = (crc_state_q == ST_FLIP) && sft_col_valid && (crc_flip_col_q != crc_nb_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_state_q      <= ST_IDLE;
      crc_z_q          <= {BGN_Z_W{1'b0}};
      crc_cols_q       <= {BGN_NB_W{1'b0}};
      crc_nb_q         <= {BGN_NB_W{1'b0}};
      crc_flip_col_q   <= {BGN_NB_W{1'b0}};
      crc_k_q          <= {K_W{1'b0}};
      crc_beats_q      <= 8'd0;
      crc_last_bytes_q <= 6'd0;
      crc_ok_q         <= 1'b0;
      crc_done_q       <= 1'b0;
      crc_soft_q       <= 1'b0;
      crc_soft_turn_q  <= 1'b0;
    end else begin
      if (crc_push) begin
        crc_soft_turn_q <= !cur_soft;
      end
      case (crc_state_q)
        ST_IDLE: begin
          if (crc_begin) begin
            crc_z_q     <= res_z;
            crc_cols_q  <= res_nb - 6'd2;
            crc_nb_q    <= res_nb;
            crc_soft_q  <= pick_soft;
            crc_state_q <= ST_GEOM;
          end
        end
        ST_GEOM: begin
          crc_k_q     <= crc_cols_q * crc_z_q;
          crc_state_q <= ST_SIZE;
        end
        ST_SIZE: begin
          crc_beats_q      <= {{(BEATS_W + 5 - D_W) {1'b0}}, crc_d_round[D_W-1:5]};
          crc_last_bytes_q <= (crc_d[4:0] == 5'd0) ? 6'd32 : {1'b0, crc_d[4:0]};
          crc_state_q      <= ST_CRC;
        end
        ST_CRC: begin
          crc_done_q  <= 1'b0;
          crc_state_q <= ST_WAIT;
        end
        ST_WAIT: begin
          if (syn_crc_done) begin
            crc_done_q <= 1'b1;
            crc_ok_q   <= syn_crc_ok;
          end
          if (crc_done_q && !crc_gb_busy) begin
            crc_flip_col_q <= crc_cols_q;
            crc_state_q    <= (crc_soft_q && !sres_from_page) ? ST_FLIP : ST_PUSH;
          end
        end
        ST_FLIP: begin
          if (crc_flip_req) begin
            crc_flip_col_q <= crc_flip_col_q + 6'd1;
          end
          if ((crc_flip_col_q == crc_nb_q) && sft_idle) begin
            crc_state_q <= ST_PUSH;
          end
        end
        default: begin
          if (crc_push) begin
            crc_state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  wire                 crc_rd_en;
  wire [BGN_COL_W-1:0] crc_rd_col;
  wire [    COL_W-1:0] crc_rd_data;
  wire                 crc_rd_valid;
  wire                 crc_out_valid;
  wire                 crc_burst_last;

  bgn_dma_gearbox u_crc_gearbox (
      .clk              (clk),
      .rst_n            (rst_n),
      .gb_start         (crc_state_q == ST_CRC),
      .gb_z             (crc_z_q),
      .gb_cols          (crc_cols_q),
      .gb_beats         (crc_beats_q),
      .gb_last_bytes    (crc_last_bytes_q),
      .gb_addr_lo       (4'd0),
      .gb_active        (crc_gb_active),
      .gb_busy          (crc_gb_busy),
      .gb_release       (crc_gb_release),
      .gb_rd_en         (crc_rd_en),
      .gb_rd_col        (crc_rd_col),
      .gb_rd_data       (crc_rd_data),
      .gb_rd_valid      (crc_rd_valid),
      .gb_out_valid     (crc_out_valid),
      .gb_out_ready     (1'b1),
      .gb_out_data      (syn_crc_in_data),
      .gb_out_bytes     (syn_crc_in_bytes),
      .gb_out_first     (syn_crc_in_first),
      .gb_out_last      (syn_crc_in_last),
      .gb_out_burst_last(crc_burst_last)
  );

  assign syn_crc_in_valid = crc_out_valid;

  // A mismatch or a kill ends the job here and frees its slot
  wire crc_end_here = (crc_state_q == ST_PUSH) ? !crc_ok_q : cur_has_data;
  wire crc_drop = crc_push && !cur_soft && crc_end_here;
  wire crc_soft_drop = crc_push && cur_soft && sres_hold && ((crc_state_q != ST_PUSH) || !crc_ok_q);
  wire crc_soft_own = crc_push && cur_soft && sres_hold && (crc_state_q == ST_PUSH) && crc_ok_q;

  // WRITE QUEUE
  wire crc_write = (crc_state_q == ST_PUSH) && crc_ok_q;
  wire crc_mismatch = (crc_state_q == ST_PUSH) && !crc_ok_q;
  wire [BGN_CPL_STATUS_W-1:0] wq_status_in = crc_mismatch ? BGN_ST_UNCORRECTABLE
      : cur_soft ? sres_status : res_status;
  wire [BGN_FLIP_W-1:0] sft_flips01;
  wire [BGN_FLIP_W-1:0] sft_flips10;

  wire [WQ_W-1:0] wq_in = {
    cur_soft ? sres_pages : {BGN_PAGES{1'b0}},
    sres_page,
    !cur_soft || sres_hold,
    cur_soft && sres_from_page,
    cur_soft,
    crc_write,
    crc_mismatch,
    wq_status_in,
    cur_soft ? sres_iter : res_iter,
    cur_soft ? sft_flips01 : res_flips01,
    cur_soft ? sft_flips10 : res_flips10,
    cur_tag,
    cur_soft ? sres_slot : res_slot,
    cur_soft ? sres_addr : res_addr,
    crc_z_q,
    crc_cols_q,
    crc_beats_q,
    crc_last_bytes_q
  };
  wire [WQ_W-1:0] wq_out;
  wire wq_valid;
  wire wq_ready;

  bgn_fifo #(
      .WIDTH (WQ_W),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_wq_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (crc_push && !crc_handover),
      .fifo_in_ready (wq_in_ready),
      .fifo_in_data  (wq_in),
      .fifo_out_valid(wq_valid),
      .fifo_out_ready(wq_ready),
      .fifo_out_data (wq_out),
      .fifo_count    (wq_count)
  );

  // DRAM STAGE
  wire                      wr_rd_en;
  wire [     BGN_COL_W-1:0] wr_rd_col;
  wire                      wr_rd_slot;
  wire [         COL_W-1:0] wr_rd_data;
  wire                      wr_rd_valid;
  wire                      wr_start;
  wire                      wr_soft_active;
  wire [         SLOTS-1:0] wr_release;
  wire [BGN_SOFT_SLOTS-1:0] wr_soft_release;
  wire                      wr_idle;

  bgn_dma_wr u_wr (
      .clk              (clk),
      .rst_n            (rst_n),
      .wq_valid         (wq_valid),
      .wq_ready         (wq_ready),
      .wq_write         (wq_out[WQ_WRITE_BIT]),
      .wq_tag           (wq_out[WQ_TAG_LSB+:BGN_TAG_W]),
      .wq_status        (wq_out[WQ_STAT_LSB+:BGN_CPL_STATUS_W]),
      .wq_iter          (wq_out[WQ_ITER_LSB+:BGN_ITER_W]),
      .wq_flips01       (wq_out[WQ_F01_LSB+:BGN_FLIP_W]),
      .wq_flips10       (wq_out[WQ_F10_LSB+:BGN_FLIP_W]),
      .wq_crc           (wq_out[WQ_CRC_BIT]),
      .wq_slot          (wq_out[WQ_SLOT_BIT]),
      .wq_addr          (wq_out[WQ_ADDR_LSB+:BGN_BUF_ADDR_W]),
      .wq_z             (wq_out[WQ_Z_LSB+:BGN_Z_W]),
      .wq_cols          (wq_out[WQ_COLS_LSB+:BGN_NB_W]),
      .wq_beats         (wq_out[WQ_BEATS_LSB+:BEATS_W]),
      .wq_last_bytes    (wq_out[WQ_LAST_LSB+:BYTES_W]),
      .wq_soft          (wq_out[WQ_SOFT_BIT]),
      .wq_hold          (wq_out[WQ_HOLD_BIT]),
      .wq_pages         (wq_out[WQ_PAGES_LSB+:BGN_PAGES]),
      .cmd_kill_mask    (cmd_kill_mask),
      .cmd_kill_timeout (cmd_kill_timeout),
      .wr_rd_en         (wr_rd_en),
      .wr_rd_col        (wr_rd_col),
      .wr_rd_slot       (wr_rd_slot),
      .wr_rd_data       (wr_rd_data),
      .wr_rd_valid      (wr_rd_valid),
      .wr_start         (wr_start),
      .wr_soft_active   (wr_soft_active),
      .wr_busy          (wr_busy),
      .wr_release       (wr_release),
      .wr_soft_release  (wr_soft_release),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awqos      (m_axi_awqos),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .dma_cpl_valid    (dma_cpl_valid),
      .cmd_dma_cpl_ready(cmd_dma_cpl_ready),
      .dma_cpl_data     (dma_cpl_data),
      .wr_cpl_fast      (wr_cpl_fast),
      .dma_pg_free_mask (dma_pg_free_mask),
      .wr_idle          (wr_idle)
  );

  // FAST-PATH OUTCOME
  assign dma_fast_end_valid    = (crc_push && crc_handover) || wr_cpl_fast;
  assign dma_fast_end_tag      = wr_cpl_fast ? dma_cpl_data[BGN_CPL_TAG_LSB+:BGN_TAG_W] : res_tag;
  assign dma_fast_end_fallback = !wr_cpl_fast;

  // FAST SLOTS
  reg              crc_slot_q;
  wire             crc_fast_rd = crc_rd_en && !crc_soft_q;
  wire             crc_fast_wait;
  wire [COL_W-1:0] crc_fast_data;
  wire             wr_fast_rd = wr_rd_en && !wr_soft_active;
  wire             wr_fast_wait;
  wire [COL_W-1:0] wr_fast_data;
  wire [SLOTS-1:0] slot_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_slot_q <= 1'b0;
    end else if (at_idle && pick_fast) begin
      crc_slot_q <= res_slot;
    end
  end

  wire [SLOTS-1:0] res_slot_bit = res_slot ? 2'b10 : 2'b01;

  bgn_dma_fast u_fast (
      .clk             (clk),
      .rst_n           (rst_n),
      .fast_alive      (dma_alive_q),
      .hdd_slot_wr_en  (hdd_slot_wr_en),
      .hdd_slot_wr_slot(hdd_slot_wr_slot),
      .hdd_slot_wr_col (hdd_slot_wr_col),
      .hdd_slot_wr_data(hdd_slot_wr_data),
      .hdd_slot_claim  (hdd_slot_claim),
      .dma_slot_free   (dma_slot_free),
      .fast_release    ((crc_drop ? res_slot_bit : {SLOTS{1'b0}}) | wr_release),
      .fast_busy       (slot_busy),
      .fast_crc_rd_en  (crc_fast_rd),
      .fast_crc_rd_slot(crc_slot_q),
      .fast_crc_rd_col (crc_rd_col),
      .fast_crc_rd_wait(crc_fast_wait),
      .fast_crc_rd_data(crc_fast_data),
      .fast_wr_rd_en   (wr_fast_rd),
      .fast_wr_rd_slot (wr_rd_slot),
      .fast_wr_rd_col  (wr_rd_col),
      .fast_wr_rd_wait (wr_fast_wait),
      .fast_wr_rd_data (wr_fast_data)
  );

  // SOFT SLOTS
  // The DRAM stage takes the column reader for its soft jobs, and the CRC stage
  // has it otherwise. The two never run a soft job at the same time.
  reg                  wr_sft_slot_q;
  reg                  wr_sft_from_page_q;
  reg [BGN_PAGE_W-1:0] wr_sft_page_q;
  reg [   BGN_Z_W-1:0] wr_sft_z_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_sft_slot_q      <= 1'b0;
      wr_sft_from_page_q <= 1'b0;
      wr_sft_page_q      <= {BGN_PAGE_W{1'b0}};
      wr_sft_z_q         <= {BGN_Z_W{1'b0}};
    end else if (wr_start) begin
      wr_sft_slot_q      <= wq_out[WQ_SLOT_BIT];
      wr_sft_from_page_q <= wq_out[WQ_SRC_BIT];
      wr_sft_page_q      <= wq_out[WQ_PAGE_LSB+:BGN_PAGE_W];
      wr_sft_z_q         <= wq_out[WQ_Z_LSB+:BGN_Z_W];
    end
  end

  wire [COL_W-1:0] sft_col_data;
  wire [BGN_SOFT_SLOTS-1:0] sres_slot_bit = sres_slot ? 2'b10 : 2'b01;
  wire sft_crc_user = !wr_soft_active;
  wire sft_col_req = sft_crc_user ? ((crc_rd_en && crc_soft_q) || crc_flip_req) : wr_rd_en;
  wire [BGN_COL_W-1:0] sft_col_idx = !sft_crc_user ? wr_rd_col
      : (crc_state_q == ST_FLIP) ? crc_flip_col_q : crc_rd_col;

  bgn_dma_soft u_soft (
      .clk(clk),
      .rst_n(rst_n),
      .sft_alive(dma_alive_q),
      .sch_slot_wr_en(sch_slot_wr_en),
      .sch_slot_wr_slot(sch_slot_wr_slot),
      .sch_slot_wr_addr(sch_slot_wr_addr),
      .sch_slot_wr_data(sch_slot_wr_data),
      .sch_soft_slot_claim(sch_soft_slot_claim),
      .dma_soft_slot_free(dma_soft_slot_free),
      .sft_own(crc_soft_own ? sres_slot_bit : {BGN_SOFT_SLOTS{1'b0}}),
      .sft_release((crc_soft_drop ? sres_slot_bit : {BGN_SOFT_SLOTS{1'b0}}) | wr_soft_release),
      .sft_busy(sft_busy),
      .sft_owned(sft_owned),
      .sft_cfg_slot(sft_crc_user ? sres_slot : wr_sft_slot_q),
      .sft_cfg_from_page(sft_crc_user ? sres_from_page : wr_sft_from_page_q),
      .sft_cfg_page(sft_crc_user ? sres_page : wr_sft_page_q),
      .sft_cfg_z(sft_crc_user ? crc_z_q : wr_sft_z_q),
      .sft_cfg_flips(sft_crc_user),
      .sft_flip_clear((crc_state_q == ST_GEOM) && crc_soft_q),
      .sft_col_req(sft_col_req),
      .sft_col_idx(sft_col_idx),
      .sft_col_valid(sft_col_valid),
      .sft_col_data(sft_col_data),
      .sft_idle(sft_idle),
      .sft_flips01(sft_flips01),
      .sft_flips10(sft_flips10),
      .dma_pg_rd_en(dma_pg_rd_en),
      .dma_pg_rd_page(dma_pg_rd_page),
      .dma_pg_rd_col(dma_pg_rd_col),
      .cmd_dma_pg_rd_data(cmd_dma_pg_rd_data)
  );

  assign crc_rd_data  = crc_soft_q ? sft_col_data : crc_fast_data;
  assign crc_rd_valid = crc_soft_q ? sft_col_valid : !crc_fast_wait;
  assign wr_rd_data   = wr_soft_active ? sft_col_data : wr_fast_data;
  assign wr_rd_valid  = wr_soft_active ? sft_col_valid : !wr_fast_wait;

  // ENCODER READS
  // The read engine's data FIFO is ready in reset, so R is held off until the
  // first edge after reset, as every other port is.
  wire rd_rready;
  wire rd_data_last;
  wire rd_idle;

  bgn_dma_rd u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req_valid (enc_rd_req_valid),
      .rd_req_ready (dma_rd_req_ready),
      .rd_req_addr  (enc_rd_req_addr),
      .rd_req_beats (enc_rd_req_beats),
      .rd_data_valid(dma_rd_data_valid),
      .rd_data_ready(enc_rd_data_ready),
      .rd_data      (dma_rd_data),
      .rd_data_err  (dma_rd_data_err),
      .rd_data_last (rd_data_last),
      .rd_idle      (rd_idle),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid && dma_alive_q),
      .m_axi_rready (rd_rready)
  );

  assign m_axi_rready = rd_rready && dma_alive_q;

  // IDLE
  // A claimed slot keeps the output path awake, since its writes need the slot clock.
  // Reads count too, because no AXI transaction may be outstanding when the Q-channel accepts.
  assign dma_idle = (res_count == 2'd0) && (sres_count == 2'd0) && (crc_state_q == ST_IDLE) &&
      !crc_gb_busy && (wq_count == 2'd0) && wr_idle && (slot_busy == {SLOTS{1'b0}}) &&
      (sft_busy == {BGN_SOFT_SLOTS{1'b0}}) && sft_idle && rd_idle;

  wire dma_unused = ^{rd_data_last, crc_gb_active, crc_gb_release, crc_burst_last,
      crc_three_k[K_W+1:D_W+2], crc_three_k[1:0], crc_d_round[4:0]};

endmodule
