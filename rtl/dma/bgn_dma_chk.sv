// Bound checker of the output path: AXI4 write master rules, slot ownership and the soft results.
`include "bgn_size.vh"

module bgn_dma_chk (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            hdd_slot_wr_en,
    input logic                            hdd_slot_wr_slot,
    input logic [`BGN_SIZE_FAST_SLOTS-1:0] dma_slot_free,
    input logic [`BGN_SIZE_FAST_SLOTS-1:0] hdd_slot_claim,
    input logic [`BGN_SIZE_FAST_SLOTS-1:0] slot_busy,
    input logic                            hdd_res_valid,
    input logic                            dma_res_ready,
    input logic [     `BGN_SIZE_RES_W-1:0] hdd_res_data,
    input logic                            crc_rd_en,
    input logic                            crc_slot_q,
    input logic                            wr_rd_en,
    input logic                            wr_rd_slot,
    input logic [     `BGN_SIZE_LANES-1:0] sch_slot_wr_en,
    input logic                            sch_slot_wr_slot,
    input logic [`BGN_SIZE_SOFT_SLOTS-1:0] dma_soft_slot_free,
    input logic [`BGN_SIZE_SOFT_SLOTS-1:0] sch_soft_slot_claim,
    input logic [`BGN_SIZE_SOFT_SLOTS-1:0] sft_busy,
    input logic [`BGN_SIZE_SOFT_SLOTS-1:0] sft_release,
    input logic                            sch_res_valid,
    input logic                            dma_sres_ready,
    input logic [    `BGN_SIZE_SRES_W-1:0] sch_res_data,
    input logic                            crc_soft_q,
    input logic                            wr_soft_active,
    input logic                            crc_handover,
    input logic                            crc_push,
    input logic                            wr_cpl_fast,
    input logic                            dma_fast_end_valid,
    input logic                            dma_fast_end_fallback,
    input logic [     `BGN_SIZE_PAGES-1:0] dma_pg_free_mask,
    input logic                            syn_crc_in_valid,
    input logic                            syn_crc_in_first,
    input logic                            syn_crc_in_last,
    input logic                            dma_cpl_valid,
    input logic                            cmd_dma_cpl_ready,
    input logic [     `BGN_SIZE_CPL_W-1:0] dma_cpl_data,
    input logic                            dma_idle,
    input logic [  `BGN_SIZE_AXI_ID_W-1:0] m_axi_awid,
    input logic [`BGN_SIZE_AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [ `BGN_SIZE_AXI_LEN_W-1:0] m_axi_awlen,
    input logic [                     2:0] m_axi_awsize,
    input logic [                     1:0] m_axi_awburst,
    input logic                            m_axi_awvalid,
    input logic                            m_axi_awready,
    input logic [`BGN_SIZE_AXI_DATA_W-1:0] m_axi_wdata,
    input logic [`BGN_SIZE_AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                            m_axi_wlast,
    input logic                            m_axi_wvalid,
    input logic                            m_axi_wready,
    input logic [  `BGN_SIZE_AXI_ID_W-1:0] m_axi_bid,
    input logic                            m_axi_bvalid,
    input logic                            m_axi_bready,
    input logic                            m_axi_arvalid,
    input logic                            burst_pop,
    input logic                            burst_valid
);

  localparam int OUTSTANDING = 16;
  localparam int BOUNDARY = 512;
  localparam int BEAT_BYTES = 32;
  localparam logic [3:0] WR_ID = 4'd1;
  localparam logic [4:0] LEN_LAST = 5'(OUTSTANDING);
  localparam logic [5:0] OPEN_MAX = 6'(OUTSTANDING);

  // BURST BOOKKEEPING
  // Lengths of accepted bursts whose data is still to be sent, and bursts retired by the engine
  logic [`BGN_SIZE_AXI_LEN_W-1:0] len_fifo_q[OUTSTANDING + 1];
  logic [4:0] len_wr_q;
  logic [4:0] len_rd_q;
  logic [5:0] len_count_q;
  logic [8:0] w_beat_q;
  logic [5:0] aw_open_q;  // AW accepted, burst not yet retired
  logic [5:0] w_last_count_q;  // WLAST beats sent, modulo 64
  logic [5:0] retired_q;  // bursts retired, modulo 64

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire w_last_fire = w_fire && m_axi_wlast;
  wire [`BGN_SIZE_AXI_LEN_W-1:0] w_len = len_fifo_q[len_rd_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_wr_q       <= '0;
      len_rd_q       <= '0;
      len_count_q    <= '0;
      w_beat_q       <= '0;
      aw_open_q      <= '0;
      w_last_count_q <= '0;
      retired_q      <= '0;
    end else begin
      if (aw_fire) begin
        len_fifo_q[len_wr_q] <= m_axi_awlen;
        len_wr_q <= (len_wr_q == LEN_LAST) ? '0 : len_wr_q + 5'd1;
      end
      if (w_last_fire) begin
        len_rd_q <= (len_rd_q == LEN_LAST) ? '0 : len_rd_q + 5'd1;
      end
      len_count_q <= len_count_q + 6'(aw_fire) - 6'(w_last_fire);
      if (w_fire) begin
        w_beat_q <= m_axi_wlast ? '0 : w_beat_q + 9'd1;
      end
      aw_open_q      <= aw_open_q + 6'(aw_fire) - 6'(burst_pop);
      w_last_count_q <= w_last_count_q + 6'(w_last_fire);
      retired_q      <= retired_q + 6'(burst_pop);
    end
  end

  // AW CHANNEL
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ))
  else $error("AW changed while waiting for AWREADY");

  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awid == WR_ID && m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01)
  else $error("AW fixed fields");

  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awlen <= 8'd15)
  else $error("AWLEN above 15");

  a_aw_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awaddr[4:0] == 5'd0 &&
      (int'(m_axi_awaddr[8:0]) + (int'(m_axi_awlen) + 1) * BEAT_BYTES) <= BOUNDARY)
  else $error("burst crosses a 512-byte boundary");

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) aw_open_q <= OPEN_MAX)
  else $error("more than 16 bursts outstanding");

  // W CHANNEL
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ))
  else $error("W changed while waiting for WREADY");

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> len_count_q != '0)
  else $error("W beat ahead of its AW");

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && len_count_q != '0 |-> m_axi_wlast == (w_beat_q == {1'b0, w_len}))
  else $error("WLAST not on the last beat of the burst");

  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid |-> m_axi_wstrb != '0 && ((m_axi_wstrb & (m_axi_wstrb + 32'd1)) == '0))
  else $error("WSTRB not a run of low bytes");

  a_w_full_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wlast |-> &m_axi_wstrb)
  else $error("partial strobe before the last beat of a burst");

  // B CHANNEL
  // Any B beat may come. A burst is retired by a B handshake with the write ID, never ahead of
  // the WLAST beats sent, and every such handshake retires one while fewer bursts are retired
  // than have sent WLAST.
  wire b_ours = b_fire && m_axi_bid == WR_ID;
  wire b_waiting = w_last_count_q != retired_q;

  a_b_retires_ours :
  assert property (@(posedge clk) disable iff (!rst_n) burst_pop |-> b_ours)
  else $error("burst retired without a B handshake of the write ID");

  a_b_retires_sent :
  assert property (@(posedge clk) disable iff (!rst_n) burst_pop |-> b_waiting)
  else $error("burst retired before its WLAST beat");

  a_b_retires_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) b_ours && b_waiting |-> burst_pop)
  else $error("B beat dropped while a burst waits for its response");

  a_burst_pop_filled :
  assert property (@(posedge clk) disable iff (!rst_n) burst_pop |-> burst_valid)
  else $error("pop of an empty burst FIFO");

  a_ar_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dma_idle |-> !m_axi_arvalid)
  else $error("read address raised while idle");

  // SLOTS
  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) (hdd_slot_claim & ~dma_slot_free) == '0)
  else $error("claim of a slot that is not free");

  a_claim_one :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(hdd_slot_claim) <= 1)
  else $error("two slots claimed at once");

  a_write_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) hdd_slot_wr_en |-> slot_busy[hdd_slot_wr_slot])
  else $error("slot write without a claim");

  a_result_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdd_res_valid && hdd_res_data[44] |-> slot_busy[hdd_res_data[43]])
  else $error("result with data for a free slot");

  a_slot_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(hdd_slot_wr_en && crc_rd_en && hdd_slot_wr_slot == crc_slot_q) &&
    !(hdd_slot_wr_en && wr_rd_en && hdd_slot_wr_slot == wr_rd_slot) &&
    !(crc_rd_en && wr_rd_en && crc_slot_q == wr_rd_slot))
  else $error("two accesses to one slot port in a cycle");

  a_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    (crc_rd_en |-> slot_busy[crc_slot_q]) and (wr_rd_en |-> slot_busy[wr_rd_slot]))
  else $error("read of a free slot");

  // HANDSHAKES
  a_res_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdd_res_valid && !dma_res_ready |=> hdd_res_valid && $stable(
      hdd_res_data
  ))
  else $error("result withdrawn or changed");

  a_cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_cpl_valid && !cmd_dma_cpl_ready |=> dma_cpl_valid && $stable(
      dma_cpl_data
  ))
  else $error("completion withdrawn or changed");

  a_cpl_path :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_cpl_valid |-> dma_cpl_data[13:12] == 2'd1 || dma_cpl_data[13:12] == 2'd2)
  else $error("completion path neither fast nor soft");

  // SOFT SLOTS AND RESULTS
  a_soft_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) (sch_soft_slot_claim & ~dma_soft_slot_free) == '0)
  else $error("claim of a soft slot that is not free");

  a_soft_claim_one :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(sch_soft_slot_claim) <= 1)
  else $error("two soft slots claimed at once");

  a_soft_write_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) sch_slot_wr_en != '0 |-> sft_busy[sch_slot_wr_slot])
  else $error("soft slot write without a claim");

  a_soft_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (sft_release & ~sft_busy) == '0)
  else $error("release of a soft slot that is not claimed");

  a_sres_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_res_valid && !dma_sres_ready |=> sch_res_valid && $stable(
      sch_res_data
  ))
  else $error("soft result withdrawn or changed");

  // A result that reads its slot names a claimed one
  a_sres_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_res_valid && sch_res_data[50:47] == 4'd1 && !sch_res_data[44] |-> sft_busy[sch_res_data[43]])
  else $error("soft result with data for a free slot");

  // One pass at a time uses the soft column reader
  a_reader_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_soft_active && crc_soft_q && crc_rd_en))
  else $error("both passes on the soft column reader");

  // FAST-PATH OUTCOME
  a_end_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(crc_push && crc_handover && wr_cpl_fast))
  else $error("hand-over and fast completion in one cycle");

  a_end_fallback :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_fast_end_valid && dma_fast_end_fallback |-> crc_push && crc_handover)
  else $error("fallback end without a hand-over");

  a_pages_with_cpl :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_pg_free_mask != '0 |-> dma_cpl_valid && cmd_dma_cpl_ready && dma_cpl_data[13:12] == 2'd2)
  else $error("pages released without a soft completion");

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_idle |-> !m_axi_awvalid && !m_axi_wvalid && aw_open_q == '0 && !dma_cpl_valid)
  else $error("idle with a transaction outstanding");

  // CRC STREAM FRAMING
  logic crc_open_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_open_q <= 1'b0;
    end else if (syn_crc_in_valid) begin
      crc_open_q <= !syn_crc_in_last;
    end
  end

  a_crc_frame :
  assert property (@(posedge clk) disable iff (!rst_n) syn_crc_in_valid |-> syn_crc_in_first == !crc_open_q)
  else $error("CRC stream framing");

endmodule

bind bgn_dma bgn_dma_chk u_bgn_dma_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .hdd_slot_wr_en       (hdd_slot_wr_en),
    .hdd_slot_wr_slot     (hdd_slot_wr_slot),
    .dma_slot_free        (dma_slot_free),
    .hdd_slot_claim       (hdd_slot_claim),
    .slot_busy            (slot_busy),
    .hdd_res_valid        (hdd_res_valid),
    .dma_res_ready        (dma_res_ready),
    .hdd_res_data         (hdd_res_data),
    .crc_rd_en            (crc_fast_rd),
    .crc_slot_q           (crc_slot_q),
    .wr_rd_en             (wr_fast_rd),
    .wr_rd_slot           (wr_rd_slot),
    .sch_slot_wr_en       (sch_slot_wr_en),
    .sch_slot_wr_slot     (sch_slot_wr_slot),
    .dma_soft_slot_free   (dma_soft_slot_free),
    .sch_soft_slot_claim  (sch_soft_slot_claim),
    .sft_busy             (sft_busy),
    .sft_release          (u_soft.sft_release),
    .sch_res_valid        (sch_res_valid),
    .dma_sres_ready       (dma_sres_ready),
    .sch_res_data         (sch_res_data),
    .crc_soft_q           (crc_soft_q),
    .wr_soft_active       (wr_soft_active),
    .crc_handover         (crc_handover),
    .crc_push             (crc_push),
    .wr_cpl_fast          (wr_cpl_fast),
    .dma_fast_end_valid   (dma_fast_end_valid),
    .dma_fast_end_fallback(dma_fast_end_fallback),
    .dma_pg_free_mask     (dma_pg_free_mask),
    .syn_crc_in_valid     (syn_crc_in_valid),
    .syn_crc_in_first     (syn_crc_in_first),
    .syn_crc_in_last      (syn_crc_in_last),
    .dma_cpl_valid        (dma_cpl_valid),
    .cmd_dma_cpl_ready    (cmd_dma_cpl_ready),
    .dma_cpl_data         (dma_cpl_data),
    .dma_idle             (dma_idle),
    .m_axi_awid           (m_axi_awid),
    .m_axi_awaddr         (m_axi_awaddr),
    .m_axi_awlen          (m_axi_awlen),
    .m_axi_awsize         (m_axi_awsize),
    .m_axi_awburst        (m_axi_awburst),
    .m_axi_awvalid        (m_axi_awvalid),
    .m_axi_awready        (m_axi_awready),
    .m_axi_wdata          (m_axi_wdata),
    .m_axi_wstrb          (m_axi_wstrb),
    .m_axi_wlast          (m_axi_wlast),
    .m_axi_wvalid         (m_axi_wvalid),
    .m_axi_wready         (m_axi_wready),
    .m_axi_bid            (m_axi_bid),
    .m_axi_bvalid         (m_axi_bvalid),
    .m_axi_bready         (m_axi_bready),
    .m_axi_arvalid        (m_axi_arvalid),
    .burst_pop            (u_wr.b_take),
    .burst_valid          (u_wr.burst_out_valid)
);
