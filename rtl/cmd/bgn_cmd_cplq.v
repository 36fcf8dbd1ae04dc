// Completion queue and completion port.
`include "bgn_size.vh"

module bgn_cmd_cplq (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       prs_cpl_valid,
    input  wire [`BGN_SIZE_CPL_W-1:0] prs_cpl_data,
    input  wire                       dma_cpl_valid,
    output wire                       cmd_dma_cpl_ready,
    input  wire [`BGN_SIZE_CPL_W-1:0] dma_cpl_data,
    input  wire                       enc_cpl_valid,
    output wire                       cmd_enc_cpl_ready,
    input  wire [`BGN_SIZE_CPL_W-1:0] enc_cpl_data,
    output wire                       m_cpl_tvalid,
    input  wire                       m_cpl_tready,
    output wire [`BGN_SIZE_CPL_W-1:0] m_cpl_tdata,
    output wire                       cpq_dma_commit,
    output wire                       cpq_enc_commit,
    output wire                       cpq_free_valid,
    output wire [`BGN_SIZE_TAG_W-1:0] cpq_free_tag,
    output wire                       cmd_cpl_pending
);

  `include "bgn_defs.vh"

  wire               cpq_in_ready;
  wire [BGN_TAG_W:0] cpq_count;
  reg                cpq_enc_turn_q;  // the encoder wins the next tie

  // SOURCE SELECT
  // Parser completions win the write port. They come at most once a frame,
  // so the engines wait at most one cycle for each of them. The output path
  // and the encoder take turns when both offer.
  wire               cpq_engine_open = cpq_in_ready && !prs_cpl_valid;
  wire               cpq_pick_enc = enc_cpl_valid && (!dma_cpl_valid || cpq_enc_turn_q);

  assign cmd_dma_cpl_ready = cpq_engine_open && !cpq_pick_enc;
  assign cmd_enc_cpl_ready = cpq_engine_open && cpq_pick_enc;
  assign cpq_dma_commit    = dma_cpl_valid && cmd_dma_cpl_ready;
  assign cpq_enc_commit    = enc_cpl_valid && cmd_enc_cpl_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpq_enc_turn_q <= 1'b0;
    end else if (cpq_dma_commit || cpq_enc_commit) begin
      cpq_enc_turn_q <= cpq_dma_commit;
    end
  end

  // QUEUE
  reg [BGN_CPL_W-1:0] cpq_in_data;

  always @(*) begin
    if (prs_cpl_valid) begin
      cpq_in_data = prs_cpl_data;
    end else if (cpq_pick_enc) begin
      cpq_in_data = enc_cpl_data;
    end else begin
      cpq_in_data = dma_cpl_data;
    end
  end

  bgn_fifo #(
      .WIDTH (BGN_CPL_W),
      .DEPTH (BGN_TAGS),
      .ADDR_W(BGN_TAG_W)
  ) u_cpl_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (prs_cpl_valid || dma_cpl_valid || enc_cpl_valid),
      .fifo_in_ready (cpq_in_ready),
      .fifo_in_data  (cpq_in_data),
      .fifo_out_valid(m_cpl_tvalid),
      .fifo_out_ready(m_cpl_tready),
      .fifo_out_data (m_cpl_tdata),
      .fifo_count    (cpq_count)
  );

  assign cpq_free_valid  = m_cpl_tvalid && m_cpl_tready;
  assign cpq_free_tag    = m_cpl_tdata[BGN_CPL_TAG_LSB+:BGN_TAG_W];
  assign cmd_cpl_pending = (cpq_count != {(BGN_TAG_W + 1) {1'b0}});

endmodule
