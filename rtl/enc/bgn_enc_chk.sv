// Bound checker of the encoder: stream, completion and hand-off rules.
`include "bgn_size.vh"

module bgn_enc_chk (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            enc_job_valid,
    input logic                            enc_job_ready,
    input logic [     `BGN_SIZE_JOB_W-1:0] enc_job_data,
    input logic [      `BGN_SIZE_TAGS-1:0] cmd_kill_mask,
    input logic                            enc_cpl_valid,
    input logic                            cmd_enc_cpl_ready,
    input logic [     `BGN_SIZE_CPL_W-1:0] enc_cpl_data,
    input logic                            enc_rd_req_valid,
    input logic                            dma_rd_req_ready,
    input logic [`BGN_SIZE_BUF_ADDR_W-1:0] enc_rd_req_addr,
    input logic [   `BGN_SIZE_BEATS_W-1:0] enc_rd_req_beats,
    input logic [     `BGN_SIZE_TAG_W-1:0] rd_req_tag,
    input logic                            m_enc_tvalid,
    input logic                            m_enc_tready,
    input logic [     `BGN_SIZE_ENC_W-1:0] m_enc_tdata,
    input logic                            m_enc_tlast,
    input logic [`BGN_SIZE_ENC_USER_W-1:0] m_enc_tuser,
    input logic                            skid_in_valid,
    input logic                            skid_in_ready,
    input logic                            skid_last,
    input logic                            info_valid,
    input logic [`BGN_SIZE_ENC_INFO_W-1:0] info_data,
    input logic                            fe_solve_start,
    input logic                            solve_idle,
    input logic                            pack_valid,
    input logic                            pack_ready,
    input logic [     `BGN_SIZE_ENC_W-1:0] pack_data,
    input logic                            pack_last,
    input logic [     `BGN_SIZE_TAG_W-1:0] solve_tag
);

  localparam int TAG_W = `BGN_SIZE_TAG_W;
  localparam int BEATS_W = `BGN_SIZE_BEATS_W;
  localparam int FRAME_BEATS_LSB = 1 + TAG_W + `BGN_SIZE_CPL_STATUS_W + BEATS_W;
  localparam logic [1:0] PATH_ENCODE = 2'd3;

  // STREAM HANDSHAKE
  a_enc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_enc_tvalid && !m_enc_tready |=> m_enc_tvalid && $stable(
      {m_enc_tdata, m_enc_tlast, m_enc_tuser}
  ));

  a_enc_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_enc_tvalid));

  a_bad_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_enc_tvalid && m_enc_tuser[TAG_W] |-> m_enc_tlast);

  // The tag stays the same from the first beat of a frame to its last
  logic             in_frame_q;
  logic [TAG_W-1:0] frame_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
    end else if (m_enc_tvalid && m_enc_tready) begin
      in_frame_q <= !m_enc_tlast;
    end
  end

  always_ff @(posedge clk) begin
    if (m_enc_tvalid && m_enc_tready) frame_tag_q <= m_enc_tuser[TAG_W-1:0];
  end

  a_tag_constant :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_enc_tvalid && in_frame_q |-> m_enc_tuser[TAG_W-1:0] == frame_tag_q);

  // FRAME LENGTH
  // Beats entering the output buffer for the frame at the head of the order record
  logic [`BGN_SIZE_BEATS_W-1:0] beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q <= 8'd0;
    end else if (skid_in_valid && skid_in_ready) begin
      beats_q <= skid_last ? 8'd0 : beats_q + 8'd1;
    end
  end

  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      skid_in_valid && skid_in_ready && skid_last |->
      info_valid && beats_q + 8'd1 == info_data[FRAME_BEATS_LSB+:BEATS_W]);

  a_frame_not_long :
  assert property (@(posedge clk) disable iff (!rst_n)
      skid_in_valid && info_valid |-> beats_q < info_data[FRAME_BEATS_LSB+:BEATS_W]);

  a_pack_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_valid && pack_ready |-> info_valid && solve_tag == info_data[1+:TAG_W]);

  a_pack_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_valid && !pack_ready |=> pack_valid && $stable(
      {pack_data, pack_last}
  ));

  // SOLVER HAND-OFF
  a_solve_free :
  assert property (@(posedge clk) disable iff (!rst_n) fe_solve_start |-> solve_idle);

  // COMPLETIONS AND REQUESTS
  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_cpl_valid && !cmd_enc_cpl_ready |=> enc_cpl_valid && $stable(
      enc_cpl_data
  ));

  a_cpl_path :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_cpl_valid |-> enc_cpl_data[13:12] == PATH_ENCODE && enc_cpl_data[63:14] == '0 &&
      enc_cpl_data[7:5] == '0);

  a_rd_req_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_rd_req_valid |-> enc_rd_req_beats != 8'd0);

  // A job killed in the cycle before never offers its read request, so it issues no read.
  // A request not yet taken is withdrawn for that reason alone.
  logic [`BGN_SIZE_TAGS-1:0] kill_mask_q;

  always_ff @(posedge clk) begin
    kill_mask_q <= cmd_kill_mask;
  end

  a_rd_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_rd_req_valid && !dma_rd_req_ready |=> kill_mask_q[rd_req_tag] ||
      (enc_rd_req_valid && $stable(
      {enc_rd_req_addr, enc_rd_req_beats}
  )));

  a_rd_req_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_rd_req_valid |-> !kill_mask_q[rd_req_tag]);

  // Producer rule of the job queue
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_job_valid && !enc_job_ready |=> enc_job_valid && $stable(
      enc_job_data
  ));

endmodule

bind bgn_enc bgn_enc_chk u_bgn_enc_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .enc_job_valid    (enc_job_valid),
    .enc_job_ready    (enc_job_ready),
    .enc_job_data     (enc_job_data),
    .cmd_kill_mask    (cmd_kill_mask),
    .enc_cpl_valid    (enc_cpl_valid),
    .cmd_enc_cpl_ready(cmd_enc_cpl_ready),
    .enc_cpl_data     (enc_cpl_data),
    .enc_rd_req_valid (enc_rd_req_valid),
    .dma_rd_req_ready (dma_rd_req_ready),
    .enc_rd_req_addr  (enc_rd_req_addr),
    .enc_rd_req_beats (enc_rd_req_beats),
    .rd_req_tag       (disp_job_tag),
    .m_enc_tvalid     (m_enc_tvalid),
    .m_enc_tready     (m_enc_tready),
    .m_enc_tdata      (m_enc_tdata),
    .m_enc_tlast      (m_enc_tlast),
    .m_enc_tuser      (m_enc_tuser),
    .skid_in_valid    (skid_in_valid),
    .skid_in_ready    (skid_in_ready),
    .skid_last        (skid_last),
    .info_valid       (info_valid),
    .info_data        (info_data),
    .fe_solve_start   (fe_solve_start),
    .solve_idle       (solve_idle),
    .pack_valid       (pack_valid),
    .pack_ready       (pack_ready),
    .pack_data        (pack_data),
    .pack_last        (pack_last),
    .solve_tag        (solve_tag)
);
