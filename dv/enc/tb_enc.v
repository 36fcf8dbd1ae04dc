// Encoder unit testbench top: the encoder and its read engine.
module tb_enc (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         enc_job_valid,
    output wire         enc_job_ready,
    input  wire [ 51:0] enc_job_data,
    input  wire [ 31:0] cmd_kill_mask,
    input  wire [ 31:0] cmd_kill_timeout,
    output wire         enc_cpl_valid,
    input  wire         cmd_enc_cpl_ready,
    output wire [ 63:0] enc_cpl_data,
    input  wire [ 63:0] reg_code_z,
    input  wire [ 47:0] reg_code_nb,
    output wire [  2:0] enc_col_code,
    output wire [  5:0] enc_col_idx,
    input  wire [ 29:0] reg_enc_col_desc,
    output wire         m_enc_tvalid,
    input  wire         m_enc_tready,
    output wire [255:0] m_enc_tdata,
    output wire         m_enc_tlast,
    output wire [  5:0] m_enc_tuser,
    output wire         enc_idle,
    output wire         rd_idle,
    output wire [  3:0] m_axi_arid,
    output wire [ 39:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    input  wire [  3:0] m_axi_rid,
    input  wire [255:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready
);

  wire         enc_rd_req_valid;
  wire         dma_rd_req_ready;
  wire [ 34:0] enc_rd_req_addr;
  wire [  7:0] enc_rd_req_beats;
  wire         dma_rd_data_valid;
  wire         enc_rd_data_ready;
  wire [255:0] dma_rd_data;
  wire         dma_rd_data_err;
  wire         dma_rd_data_last;

  bgn_enc u_enc (
      .clk              (clk),
      .rst_n            (rst_n),
      .enc_job_valid    (enc_job_valid),
      .enc_job_ready    (enc_job_ready),
      .enc_job_data     (enc_job_data),
      .cmd_kill_mask    (cmd_kill_mask),
      .cmd_kill_timeout (cmd_kill_timeout),
      .enc_cpl_valid    (enc_cpl_valid),
      .cmd_enc_cpl_ready(cmd_enc_cpl_ready),
      .enc_cpl_data     (enc_cpl_data),
      .reg_code_z       (reg_code_z),
      .reg_code_nb      (reg_code_nb),
      .enc_col_code     (enc_col_code),
      .enc_col_idx      (enc_col_idx),
      .reg_enc_col_desc (reg_enc_col_desc),
      .enc_rd_req_valid (enc_rd_req_valid),
      .dma_rd_req_ready (dma_rd_req_ready),
      .enc_rd_req_addr  (enc_rd_req_addr),
      .enc_rd_req_beats (enc_rd_req_beats),
      .dma_rd_data_valid(dma_rd_data_valid),
      .enc_rd_data_ready(enc_rd_data_ready),
      .dma_rd_data      (dma_rd_data),
      .dma_rd_data_err  (dma_rd_data_err),
      .m_enc_tvalid     (m_enc_tvalid),
      .m_enc_tready     (m_enc_tready),
      .m_enc_tdata      (m_enc_tdata),
      .m_enc_tlast      (m_enc_tlast),
      .m_enc_tuser      (m_enc_tuser),
      .enc_idle         (enc_idle)
  );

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
      .rd_data_last (dma_rd_data_last),
      .rd_idle      (rd_idle),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (),
      .m_axi_arcache(),
      .m_axi_arprot (),
      .m_axi_arqos  (),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

endmodule
