// AXI4 read engine: splits buffer reads into bursts and returns the beats in order.
`include "bgn_size.vh"

module bgn_dma_rd (
    input  wire                            clk,
    input  wire                            rst_n,
    // read requests
    input  wire                            rd_req_valid,
    output wire                            rd_req_ready,
    input  wire [`BGN_SIZE_BUF_ADDR_W-1:0] rd_req_addr,    // buffer address in 32-byte units
    input  wire [   `BGN_SIZE_BEATS_W-1:0] rd_req_beats,   // 1 or more
    // read data, in request order
    output wire                            rd_data_valid,
    input  wire                            rd_data_ready,
    output wire [`BGN_SIZE_AXI_DATA_W-1:0] rd_data,
    output wire                            rd_data_err,    // RRESP was SLVERR or DECERR
    output wire                            rd_data_last,   // last beat of the request
    output wire                            rd_idle,
    // AXI4 read channels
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

  localparam integer BEAT_ADDR_W = BGN_BUF_ADDR_W;
  localparam integer BEATS_W = BGN_BEATS_W;
  localparam integer BURST_W = 5;  // 1..16 beats
  localparam integer OUT_W = 5;  // 0..16 bursts
  localparam integer TRK_ADDR_W = 4;
  localparam integer DATA_FIFO_DEPTH = 4;
  localparam integer DATA_FIFO_ADDR_W = 2;
  localparam integer DATA_FIFO_W = BGN_AXI_DATA_W + 2;
  localparam [OUT_W-1:0] OUT_MAX = BGN_AXI_OUTSTANDING[OUT_W-1:0];
  localparam [BURST_W-1:0] BURST_MAX = BGN_AXI_MAX_BEATS[BURST_W-1:0];

  localparam [2:0] AR_SIZE_32 = 3'd5;
  localparam [1:0] AR_BURST_INCR = 2'b01;
  localparam [3:0] AR_CACHE = 4'b0010;  // normal, non-cacheable, non-bufferable

  // REQUEST SPLITTER
  reg req_active_q;
  reg [BEAT_ADDR_W-1:0] req_addr_q;
  reg [BEATS_W-1:0] req_left_q;

  reg ar_valid_q;
  reg [BEAT_ADDR_W-1:0] ar_addr_q;
  reg [BURST_W-1:0] ar_beats_q;
  reg [OUT_W-1:0] outstanding_q;

  wire trk_in_ready;
  wire ar_fire = ar_valid_q && m_axi_arready;
  wire r_burst_done;
  wire r_read_done;
  reg r_resync_q;

  // Bursts issued but not retired, counting the one in the AR register
  wire [OUT_W-1:0] in_flight = outstanding_q + {{(OUT_W - 1) {1'b0}}, ar_valid_q};
  wire ar_room = (!ar_valid_q || ar_fire) && (in_flight < OUT_MAX) && trk_in_ready;

  // A request is taken only in a cycle in which its first burst loads the AR register, because
  // the encoder may drop a killed job up to the hand-over but never once ARVALID is up. The
  // AR register must be empty rather than firing, which keeps ARREADY off the request port.
  assign rd_req_ready = !req_active_q && !ar_valid_q && (in_flight < OUT_MAX) && trk_in_ready &&
      !r_resync_q;

  wire [BEAT_ADDR_W-1:0] split_addr = req_active_q ? req_addr_q : rd_req_addr;
  wire [BEATS_W-1:0] split_left = req_active_q ? req_left_q : rd_req_beats;

  // A burst stops at the next 512-byte boundary, which is every 16 beats
  wire [BURST_W-1:0] to_boundary = BURST_MAX - {1'b0, split_addr[3:0]};
  wire [    BURST_W-1:0] burst_beats =
      ({{(BEATS_W - BURST_W) {1'b0}}, to_boundary} < split_left) ? to_boundary :
      split_left[BURST_W-1:0];
  wire burst_final = ({{(BEATS_W - BURST_W) {1'b0}}, burst_beats} == split_left);
  wire req_take = rd_req_valid && rd_req_ready;
  wire ar_load = req_active_q ? ar_room && !r_resync_q : req_take;

  // In a resync the rest of a request in progress is not read. Its bursts still pass through the
  // tracker and are filled with error beats, so the request ends without issuing an address
  // that the slave's shifted beats could be matched to.
  wire split_skip = req_active_q && r_resync_q && trk_in_ready;
  wire split_load = ar_load || split_skip;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_active_q  <= 1'b0;
      req_addr_q    <= {BEAT_ADDR_W{1'b0}};
      req_left_q    <= {BEATS_W{1'b0}};
      ar_valid_q    <= 1'b0;
      ar_addr_q     <= {BEAT_ADDR_W{1'b0}};
      ar_beats_q    <= {BURST_W{1'b0}};
      outstanding_q <= {OUT_W{1'b0}};
    end else begin
      if (split_load) begin
        req_active_q <= !burst_final;
        req_addr_q   <= split_addr + {{(BEAT_ADDR_W - BURST_W) {1'b0}}, burst_beats};
        req_left_q   <= split_left - {{(BEATS_W - BURST_W) {1'b0}}, burst_beats};
      end

      if (ar_load) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= split_addr;
        ar_beats_q <= burst_beats;
      end else if (ar_fire) begin
        ar_valid_q <= 1'b0;
      end

      outstanding_q <= outstanding_q + {{(OUT_W - 1) {1'b0}}, ar_fire} -
          {{(OUT_W - 1) {1'b0}}, r_read_done};
    end
  end

  assign m_axi_arid    = BGN_AXI_RD_ID[BGN_AXI_ID_W-1:0];
  assign m_axi_araddr  = {ar_addr_q, 5'd0};
  assign m_axi_arlen   = {{(BGN_AXI_LEN_W - BURST_W) {1'b0}}, ar_beats_q - 1'b1};
  assign m_axi_arsize  = AR_SIZE_32;
  assign m_axi_arburst = AR_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = AR_CACHE;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arqos   = 4'b0000;
  assign m_axi_arvalid = ar_valid_q;

  // BURST TRACKER
  // One entry per burst, popped with its last beat, holds its length, whether it ends a request
  // and whether it was skipped in a resync
  wire               trk_out_valid;
  wire               trk_out_final;
  wire               trk_out_skip;
  wire [BURST_W-1:0] trk_out_beats;

  bgn_fifo #(
      .WIDTH (BURST_W + 2),
      .DEPTH (BGN_AXI_OUTSTANDING),
      .ADDR_W(TRK_ADDR_W)
  ) u_trk (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (split_load),
      .fifo_in_ready (trk_in_ready),
      .fifo_in_data  ({burst_beats, burst_final, split_skip}),
      .fifo_out_valid(trk_out_valid),
      .fifo_out_ready(r_burst_done),
      .fifo_out_data ({trk_out_beats, trk_out_final, trk_out_skip}),
      .fifo_count    ()
  );

  // BEAT COUNT
  // Bursts end on their own beat count, not on RLAST. An R beat counts only when it carries the
  // read ID and a burst has been accepted on AR, and any other beat is accepted and dropped,
  // even with the data buffer full, so that no later burst can claim it.
  // RLAST on another beat than the counted last, or missing on it, marks that beat as an error.
  // A burst cut short by an early RLAST is filled up with error beats while RREADY stays low, so
  // every request still gets its beats and the encoder ends the job with a read error. A skipped
  // burst is filled whole, with nothing outstanding, so RREADY stays high for stray beats.
  wire               data_in_ready;
  reg  [BURST_W-1:0] r_beat_q;  // beats of the oldest burst handed on so far
  reg                r_fill_q;  // filling the rest of a burst that ended early

  wire               r_fire = m_axi_rvalid && m_axi_rready;
  wire               r_ours = (m_axi_rid == BGN_AXI_RD_ID[BGN_AXI_ID_W-1:0]);
  wire               r_owed = (outstanding_q != {OUT_W{1'b0}});
  wire               r_take = r_fire && r_ours && r_owed;
  wire               r_skip = trk_out_valid && trk_out_skip;
  wire               r_filling = r_fill_q || r_skip;
  wire               r_fill = r_filling && data_in_ready;
  wire               r_push = r_take || r_fill;
  wire               r_count_last = (r_beat_q == trk_out_beats - 1'b1);
  wire               r_last_wrong = (m_axi_rlast != r_count_last);
  wire               r_misplaced = r_take && r_last_wrong;
  wire               r_early = r_misplaced && m_axi_rlast;
  wire               r_bad = r_filling || r_resync_q || m_axi_rresp[1] || r_last_wrong;

  assign r_burst_done = r_push && r_count_last;
  assign r_read_done  = r_burst_done && !trk_out_skip;
  assign m_axi_rready = !r_fill_q && (data_in_ready || !r_owed);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_beat_q <= {BURST_W{1'b0}};
      r_fill_q <= 1'b0;
    end else begin
      if (r_burst_done) begin
        r_beat_q <= {BURST_W{1'b0}};
      end else if (r_push) begin
        r_beat_q <= r_beat_q + 1'b1;
      end

      if (r_burst_done) begin
        r_fill_q <= 1'b0;
      end else if (r_early) begin
        r_fill_q <= 1'b1;
      end
    end
  end

  // OWED RLAST COUNT
  // Bursts accepted on AR whose RLAST has not arrived, whether or not the beat was taken. An
  // RLAST with none owed is a stray and leaves the count at zero. Outside a resync it equals
  // outstanding_q, and in a resync only the address already in the AR register can still be
  // accepted, so it never passes OUT_MAX.
  reg [OUT_W-1:0] r_rlast_owed_q;
  wire r_rlast_paid = r_fire && r_ours && m_axi_rlast && (r_rlast_owed_q != {OUT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_rlast_owed_q <= {OUT_W{1'b0}};
    end else begin
      r_rlast_owed_q <= r_rlast_owed_q + {{(OUT_W - 1) {1'b0}}, ar_fire} -
          {{(OUT_W - 1) {1'b0}}, r_rlast_paid};
    end
  end

  // RESYNC
  // After a burst of the wrong length the slave's beats no longer line up with the bursts, so
  // every beat taken is an error and no request is taken until the tracker is empty, every
  // accepted burst has sent its RLAST and no beat is offered. The rest of a long burst then
  // arrives with nothing owed and is dropped, however long the slave pauses before it. A slave
  // that never sends an owed RLAST holds the resync until reset.
  wire r_drained = !req_active_q && !trk_out_valid && (r_rlast_owed_q == {OUT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_resync_q <= 1'b0;
    end else if (r_misplaced) begin
      r_resync_q <= 1'b1;
    end else if (r_drained && !m_axi_rvalid) begin
      r_resync_q <= 1'b0;
    end
  end

  // READ DATA
  wire [DATA_FIFO_W-1:0] data_out;
  wire [BGN_AXI_DATA_W-1:0] r_data = r_filling ? {BGN_AXI_DATA_W{1'b0}} : m_axi_rdata;

  bgn_fifo #(
      .WIDTH (DATA_FIFO_W),
      .DEPTH (DATA_FIFO_DEPTH),
      .ADDR_W(DATA_FIFO_ADDR_W)
  ) u_data (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (r_take || r_filling),
      .fifo_in_ready (data_in_ready),
      .fifo_in_data  ({r_count_last && trk_out_final, r_bad, r_data}),
      .fifo_out_valid(rd_data_valid),
      .fifo_out_ready(rd_data_ready),
      .fifo_out_data (data_out),
      .fifo_count    ()
  );

  assign rd_data = data_out[BGN_AXI_DATA_W-1:0];
  assign rd_data_err = data_out[BGN_AXI_DATA_W];
  assign rd_data_last = data_out[BGN_AXI_DATA_W+1];

  assign rd_idle = !req_active_q && !ar_valid_q && !r_owed && !r_resync_q && !rd_data_valid;

endmodule
