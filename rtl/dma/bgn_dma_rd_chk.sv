// Bound checker of the read engine: AXI4 read master rules.
`include "bgn_size.vh"

module bgn_dma_rd_chk (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            rd_req_valid,
    input logic                            rd_req_ready,
    input logic [`BGN_SIZE_BUF_ADDR_W-1:0] rd_req_addr,
    input logic [   `BGN_SIZE_BEATS_W-1:0] rd_req_beats,
    input logic                            rd_data_valid,
    input logic                            rd_data_ready,
    input logic                            rd_data_last,
    input logic                            rd_idle,
    input logic [  `BGN_SIZE_AXI_ID_W-1:0] m_axi_arid,
    input logic [`BGN_SIZE_AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [ `BGN_SIZE_AXI_LEN_W-1:0] m_axi_arlen,
    input logic [                     2:0] m_axi_arsize,
    input logic [                     1:0] m_axi_arburst,
    input logic                            m_axi_arvalid,
    input logic                            m_axi_arready,
    input logic [  `BGN_SIZE_AXI_ID_W-1:0] m_axi_rid,
    input logic [                     1:0] m_axi_rresp,
    input logic                            m_axi_rlast,
    input logic                            m_axi_rvalid,
    input logic                            m_axi_rready,
    input logic                            data_push,
    input logic                            data_err,
    input logic                            trk_pop,
    input logic                            trk_valid,
    input logic                            trk_skip,
    input logic [                     4:0] trk_beats,
    input logic [                     4:0] rlast_owed
);

  localparam int OUTSTANDING = 16;
  localparam int BEAT_BYTES = 32;
  localparam int BOUNDARY = 512;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;

  // ADDRESS CHANNEL
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));

  a_ar_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({m_axi_arvalid, m_axi_rready}));

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arid == 4'd0 && m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01 &&
      m_axi_arlen <= 8'd15 && m_axi_araddr[4:0] == 5'd0);

  a_ar_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> {1'b0, m_axi_araddr[8:5]} + {1'b0, m_axi_arlen[3:0]} <= 5'(BOUNDARY / BEAT_BYTES - 1));

  // BURSTS IN FLIGHT
  // Lengths of accepted bursts in order. Any R beat may come, but a burst hands on exactly its
  // length in beats, whatever RLAST says, and a beat with nothing due is dropped, even while the
  // data buffer is full. Bursts skipped in a resync are never on AR and are left out here.
  logic [3:0] len_q[OUTSTANDING];
  logic [3:0] wr_q;
  logic [3:0] rd_q;
  logic [4:0] open_q;
  logic [3:0] beat_q;
  logic [8:0] due_q;  // beats accepted on AR and not yet handed on

  wire skip_oldest = trk_valid && trk_skip;
  wire read_push = data_push && !skip_oldest;
  wire read_pop = trk_pop && !skip_oldest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q   <= '0;
      rd_q   <= '0;
      open_q <= '0;
      beat_q <= '0;
      due_q  <= '0;
    end else begin
      if (ar_fire) wr_q <= wr_q + 4'd1;
      if (read_pop) rd_q <= rd_q + 4'd1;
      open_q <= open_q + 5'(ar_fire) - 5'(read_pop);
      if (data_push) beat_q <= trk_pop ? 4'd0 : beat_q + 4'd1;
      due_q <= due_q + (ar_fire ? 9'(m_axi_arlen[3:0]) + 9'd1 : 9'd0) - 9'(read_push);
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) len_q[wr_q] <= m_axi_arlen[3:0];
  end

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) open_q <= 5'(OUTSTANDING));

  a_trk_pop_filled :
  assert property (@(posedge clk) disable iff (!rst_n) trk_pop |-> trk_valid);

  a_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pop |-> data_push && open_q != 0 && beat_q == len_q[rd_q]);

  a_beat_due :
  assert property (@(posedge clk) disable iff (!rst_n) read_push |-> due_q != 0);

  a_r_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire |-> read_push == (m_axi_rid == 4'd0 && due_q != 0));

  a_rlast_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire && read_push && m_axi_rlast && beat_q == len_q[rd_q] |-> trk_pop);

  a_stray_taken :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && due_q == 0 |-> m_axi_rready);

  // OWED RLAST
  // Bursts accepted on AR against RLAST beats of the read ID, both counted modulo 256. An RLAST
  // counts only while one is owed, so a stray one changes nothing.
  logic [7:0] ar_count_q;
  logic [7:0] rlast_count_q;
  wire  [7:0] owed = ar_count_q - rlast_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_count_q    <= '0;
      rlast_count_q <= '0;
    end else begin
      ar_count_q <= ar_count_q + 8'(ar_fire);
      if (r_fire && m_axi_rid == 4'd0 && m_axi_rlast && ar_count_q != rlast_count_q)
        rlast_count_q <= rlast_count_q + 8'd1;
    end
  end

  a_owed_count :
  assert property (@(posedge clk) disable iff (!rst_n) 8'(rlast_owed) == owed);

  // No more than 16 bursts wait for RLAST, as the slave counts them
  a_owed_max :
  assert property (@(posedge clk) disable iff (!rst_n) owed <= 8'(OUTSTANDING));

  // RLAST OUT OF PLACE
  // A burst whose RLAST comes early is filled up with error beats. After any RLAST out of place
  // every beat taken is an error and no request is taken, until no burst is open or on AR, no
  // beat of a request is left to address or skip, no RLAST is owed and no beat is offered. An
  // address already on AR, or loaded with the misplaced beat, still completes its handshake.
  wire r_take = r_fire && m_axi_rid == 4'd0 && due_q != 0;
  wire count_last = beat_q == len_q[rd_q];
  wire misplaced = r_take && (m_axi_rlast != count_last);
  logic fill_q;
  logic resync_q;
  logic [9:0] asked_q;  // beats taken in requests, neither put on AR nor skipped
  wire settled = open_q == 0 && !m_axi_arvalid && asked_q == 0 && owed == 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q   <= 1'b0;
      resync_q <= 1'b0;
    end else begin
      if (trk_pop) fill_q <= 1'b0;
      else if (misplaced && m_axi_rlast) fill_q <= 1'b1;
      if (misplaced) resync_q <= 1'b1;
      else if (settled && !m_axi_rvalid) resync_q <= 1'b0;
    end
  end

  a_misplaced_error :
  assert property (@(posedge clk) disable iff (!rst_n) misplaced |-> data_push && data_err);

  a_fill_error :
  assert property (@(posedge clk) disable iff (!rst_n) fill_q && data_push |-> data_err);

  a_fill_no_rready :
  assert property (@(posedge clk) disable iff (!rst_n) fill_q |-> !m_axi_rready);

  a_resync_error :
  assert property (@(posedge clk) disable iff (!rst_n) resync_q && data_push |-> data_err);

  a_beat_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_take && !resync_q && !misplaced && m_axi_rresp < 2'd2 |-> !data_err);

  // Outside a resync every accepted burst that has not ended still owes its RLAST, and no other
  a_owed_open :
  assert property (@(posedge clk) disable iff (!rst_n) !resync_q |-> owed == 8'(open_q));

  // The rest of a request in progress at a resync is skipped, behind every burst read
  a_skip_resync :
  assert property (@(posedge clk) disable iff (!rst_n) skip_oldest |-> resync_q && open_q == 0);

  a_skip_error :
  assert property (@(posedge clk) disable iff (!rst_n) skip_oldest && data_push |-> data_err);

  a_idle_settled :
  assert property (@(posedge clk) disable iff (!rst_n) rd_idle |-> settled && !resync_q);

  // ENGINE SIDE
  // The encoder withdraws the request of a job killed before it is taken, so only a request
  // that stays offered must hold its fields
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready ##1 rd_req_valid |-> $stable(
      {rd_req_addr, rd_req_beats}
  ));

  // Every request ends in exactly one beat marked last
  logic [7:0] req_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_open_q <= '0;
    end else begin
      req_open_q <= req_open_q + 8'(rd_req_valid && rd_req_ready) -
          8'(rd_data_valid && rd_data_ready && rd_data_last);
    end
  end

  a_last_of_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_data_valid && rd_data_last |-> req_open_q != 8'd0);

  // A request is taken only with its first burst, which is on AR in the next cycle
  logic [`BGN_SIZE_BUF_ADDR_W-1:0] req_addr_q;

  always_ff @(posedge clk) begin
    if (rd_req_valid && rd_req_ready) req_addr_q <= rd_req_addr;
  end

  a_req_first_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && rd_req_ready |=> m_axi_arvalid && m_axi_araddr == {req_addr_q, 5'd0});

  // Beats taken in requests and not yet put on AR or skipped. No burst reaches beyond them.
  logic ar_wait_q;
  wire  ar_new = m_axi_arvalid && !ar_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asked_q   <= '0;
      ar_wait_q <= 1'b0;
    end else begin
      ar_wait_q <= m_axi_arvalid && !m_axi_arready;
      asked_q <= asked_q + ((rd_req_valid && rd_req_ready) ? 10'(rd_req_beats) : 10'd0) -
          (ar_new ? 10'(m_axi_arlen) + 10'd1 : 10'd0) -
          ((trk_pop && trk_skip) ? 10'(trk_beats) : 10'd0);
    end
  end

  a_ar_requested :
  assert property (@(posedge clk) disable iff (!rst_n) ar_new |-> 10'(m_axi_arlen) + 10'd1 <= asked_q);

  // A new AR is loaded and a request taken only in a cycle outside a resync
  a_resync_no_ar :
  assert property (@(posedge clk) disable iff (!rst_n) ar_new |-> !$past(resync_q));

  a_resync_no_req :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid && rd_req_ready |-> !resync_q);

  a_req_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid |-> rd_req_beats != 8'd0);

endmodule

bind bgn_dma_rd bgn_dma_rd_chk u_bgn_dma_rd_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rd_req_valid (rd_req_valid),
    .rd_req_ready (rd_req_ready),
    .rd_req_addr  (rd_req_addr),
    .rd_req_beats (rd_req_beats),
    .rd_data_valid(rd_data_valid),
    .rd_data_ready(rd_data_ready),
    .rd_data_last (rd_data_last),
    .rd_idle      (rd_idle),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .data_push    (r_push),
    .data_err     (r_bad),
    .trk_pop      (r_burst_done),
    .trk_valid    (trk_out_valid),
    .trk_skip     (trk_out_skip),
    .trk_beats    (trk_out_beats),
    .rlast_owed   (r_rlast_owed_q)
);
