// Systematic encoder: reads a sector, appends its CRC and streams the codeword with its parity.
`include "bgn_size.vh"

module bgn_enc (
    input  wire                            clk,
    input  wire                            rst_n,
    // encode job queue
    input  wire                            enc_job_valid,
    output wire                            enc_job_ready,
    input  wire [     `BGN_SIZE_JOB_W-1:0] enc_job_data,
    input  wire [      `BGN_SIZE_TAGS-1:0] cmd_kill_mask,
    input  wire [      `BGN_SIZE_TAGS-1:0] cmd_kill_timeout,
    // completions, in job order
    output wire                            enc_cpl_valid,
    input  wire                            cmd_enc_cpl_ready,
    output wire [     `BGN_SIZE_CPL_W-1:0] enc_cpl_data,
    // code table
    input  wire [ `BGN_SIZE_Z_TABLE_W-1:0] reg_code_z,
    input  wire [`BGN_SIZE_NB_TABLE_W-1:0] reg_code_nb,
    output wire [`BGN_SIZE_CODE_IDX_W-1:0] enc_col_code,
    output wire [     `BGN_SIZE_COL_W-1:0] enc_col_idx,
    input  wire [ `BGN_SIZE_COLDESC_W-1:0] reg_enc_col_desc,
    // read engine
    output wire                            enc_rd_req_valid,
    input  wire                            dma_rd_req_ready,
    output wire [`BGN_SIZE_BUF_ADDR_W-1:0] enc_rd_req_addr,
    output wire [   `BGN_SIZE_BEATS_W-1:0] enc_rd_req_beats,
    input  wire                            dma_rd_data_valid,
    output wire                            enc_rd_data_ready,
    input  wire [`BGN_SIZE_AXI_DATA_W-1:0] dma_rd_data,
    input  wire                            dma_rd_data_err,
    // encoder stream
    output wire                            m_enc_tvalid,
    input  wire                            m_enc_tready,
    output wire [     `BGN_SIZE_ENC_W-1:0] m_enc_tdata,
    output wire                            m_enc_tlast,
    output wire [`BGN_SIZE_ENC_USER_W-1:0] m_enc_tuser,
    output wire                            enc_idle
);

  `include "bgn_defs.vh"

  localparam integer SYM_W = BGN_GF_BITS;
  localparam integer Z_W = BGN_Z_W;
  localparam integer BEATS_W = BGN_BEATS_W;
  localparam integer INFO_W = BGN_ENC_INFO_W;  // {frame beats, data beats, status, tag, frame}
  localparam integer INFO_DEPTH = 8;
  localparam integer INFO_ADDR_W = 3;
  localparam integer BUF_DEPTH = 64;
  localparam integer BUF_ADDR_W = 6;
  localparam integer SKID_W = BGN_ENC_W + BGN_ENC_USER_W + 1 + BGN_CPL_STATUS_W;
  localparam integer SKID_DEPTH = 2;
  localparam integer SKID_ADDR_W = 1;
  localparam integer CPL_DEPTH = 4;
  localparam integer CPL_ADDR_W = 2;
  localparam integer CPL_FIFO_W = BGN_TAG_W + BGN_CPL_STATUS_W;

  // Solve constants, carried through the front end as one word
  localparam integer CFG_FULL = 0;
  localparam integer CFG_COEF_A = 1;
  localparam integer CFG_SHIFT_A = CFG_COEF_A + SYM_W;
  localparam integer CFG_COEF_B = CFG_SHIFT_A + Z_W;
  localparam integer CFG_SHIFT_B = CFG_COEF_B + SYM_W;
  localparam integer CFG_COEF_E = CFG_SHIFT_B + Z_W;
  localparam integer CFG_SHIFT_E = CFG_COEF_E + SYM_W;
  localparam integer CFG_COEF_CE = CFG_SHIFT_E + Z_W;
  localparam integer CFG_SHIFT_CE = CFG_COEF_CE + SYM_W;
  localparam integer CFG_LOOP_G = CFG_SHIFT_CE + Z_W;
  localparam integer CFG_LOOP_D = CFG_LOOP_G + SYM_W;
  localparam integer CFG_LOOP_L = CFG_LOOP_D + Z_W;
  localparam integer CFG_W = CFG_LOOP_L + Z_W;

  // DISPATCH
  wire                        disp_col_req;
  wire [  BGN_CODE_IDX_W-1:0] disp_col_code;
  wire [       BGN_COL_W-1:0] disp_col_idx;
  wire                        disp_info_valid;
  wire                        info_in_ready;
  wire                        disp_info_frame;
  wire [       BGN_TAG_W-1:0] disp_info_tag;
  wire [BGN_CPL_STATUS_W-1:0] disp_info_status;
  wire [         BEATS_W-1:0] disp_info_data_beats;
  wire [         BEATS_W-1:0] disp_info_frame_beats;
  wire                        disp_job_valid;
  wire                        queue_in_ready;
  wire                        fe_job_ready;
  wire [       BGN_TAG_W-1:0] disp_job_tag;
  wire [  BGN_CODE_IDX_W-1:0] disp_job_code;
  wire [             Z_W-1:0] disp_job_z;
  wire [        BGN_NB_W-1:0] disp_job_nb;
  wire [         BEATS_W-1:0] disp_job_read_beats;
  wire [     BGN_BYTES_W-1:0] disp_job_crc_pos;
  wire                        disp_job_extra;
  wire [         BEATS_W-1:0] disp_job_data_beats;
  wire [         BEATS_W-1:0] disp_job_tail_bits;
  wire [           CFG_W-1:0] disp_job_cfg;

  bgn_enc_disp u_disp (
      .clk                  (clk),
      .rst_n                (rst_n),
      .enc_job_valid        (enc_job_valid),
      .enc_job_ready        (enc_job_ready),
      .enc_job_data         (enc_job_data),
      .cmd_kill_mask        (cmd_kill_mask),
      .cmd_kill_timeout     (cmd_kill_timeout),
      .reg_code_z           (reg_code_z),
      .reg_code_nb          (reg_code_nb),
      .disp_col_req         (disp_col_req),
      .disp_col_code        (disp_col_code),
      .disp_col_idx         (disp_col_idx),
      .reg_enc_col_desc     (reg_enc_col_desc),
      .disp_rd_valid        (enc_rd_req_valid),
      .disp_rd_ready        (dma_rd_req_ready),
      .disp_rd_addr         (enc_rd_req_addr),
      .disp_rd_beats        (enc_rd_req_beats),
      .disp_info_valid      (disp_info_valid),
      .disp_info_ready      (info_in_ready),
      .disp_info_frame      (disp_info_frame),
      .disp_info_tag        (disp_info_tag),
      .disp_info_status     (disp_info_status),
      .disp_info_data_beats (disp_info_data_beats),
      .disp_info_frame_beats(disp_info_frame_beats),
      .disp_job_valid       (disp_job_valid),
      .fe_job_ready         (queue_in_ready),
      .disp_job_tag         (disp_job_tag),
      .disp_job_code        (disp_job_code),
      .disp_job_z           (disp_job_z),
      .disp_job_nb          (disp_job_nb),
      .disp_job_read_beats  (disp_job_read_beats),
      .disp_job_crc_pos     (disp_job_crc_pos),
      .disp_job_extra       (disp_job_extra),
      .disp_job_data_beats  (disp_job_data_beats),
      .disp_job_tail_bits   (disp_job_tail_bits),
      .disp_full            (disp_job_cfg[CFG_FULL]),
      .disp_coef_a          (disp_job_cfg[CFG_COEF_A+:SYM_W]),
      .disp_shift_a         (disp_job_cfg[CFG_SHIFT_A+:Z_W]),
      .disp_coef_b          (disp_job_cfg[CFG_COEF_B+:SYM_W]),
      .disp_shift_b         (disp_job_cfg[CFG_SHIFT_B+:Z_W]),
      .disp_coef_e          (disp_job_cfg[CFG_COEF_E+:SYM_W]),
      .disp_shift_e         (disp_job_cfg[CFG_SHIFT_E+:Z_W]),
      .disp_coef_ce         (disp_job_cfg[CFG_COEF_CE+:SYM_W]),
      .disp_shift_ce        (disp_job_cfg[CFG_SHIFT_CE+:Z_W]),
      .disp_loop_g          (disp_job_cfg[CFG_LOOP_G+:SYM_W]),
      .disp_loop_d          (disp_job_cfg[CFG_LOOP_D+:Z_W]),
      .disp_loop_l          (disp_job_cfg[CFG_LOOP_L+:Z_W])
  );

  // JOB QUEUE
  // Two jobs wait here ready to run, so reads run up to three jobs ahead of the
  // front end and cover the DRAM latency
  localparam integer JOB_W =
      BGN_TAG_W + BGN_CODE_IDX_W + Z_W + BGN_NB_W + BEATS_W + BGN_BYTES_W + 1 + 2 * BEATS_W + CFG_W;
  localparam integer QUEUE_DEPTH = 2;
  localparam integer QUEUE_ADDR_W = 1;

  wire                      queue_job_valid;
  wire [         JOB_W-1:0] queue_job_data;
  wire [     BGN_TAG_W-1:0] queue_job_tag;
  wire [BGN_CODE_IDX_W-1:0] queue_job_code;
  wire [           Z_W-1:0] queue_job_z;
  wire [      BGN_NB_W-1:0] queue_job_nb;
  wire [       BEATS_W-1:0] queue_job_read_beats;
  wire [   BGN_BYTES_W-1:0] queue_job_crc_pos;
  wire                      queue_job_extra;
  wire [       BEATS_W-1:0] queue_job_data_beats;
  wire [       BEATS_W-1:0] queue_job_tail_bits;
  wire [         CFG_W-1:0] queue_job_cfg;

  bgn_fifo #(
      .WIDTH (JOB_W),
      .DEPTH (QUEUE_DEPTH),
      .ADDR_W(QUEUE_ADDR_W)
  ) u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(disp_job_valid),
      .fifo_in_ready(queue_in_ready),
      .fifo_in_data({
        disp_job_cfg,
        disp_job_tail_bits,
        disp_job_data_beats,
        disp_job_extra,
        disp_job_crc_pos,
        disp_job_read_beats,
        disp_job_nb,
        disp_job_z,
        disp_job_code,
        disp_job_tag
      }),
      .fifo_out_valid(queue_job_valid),
      .fifo_out_ready(fe_job_ready),
      .fifo_out_data(queue_job_data),
      .fifo_count()
  );

  assign {
    queue_job_cfg,
    queue_job_tail_bits,
    queue_job_data_beats,
    queue_job_extra,
    queue_job_crc_pos,
    queue_job_read_beats,
    queue_job_nb,
    queue_job_z,
    queue_job_code,
    queue_job_tag
  } = queue_job_data;

  // COLUMN PORT
  // Dispatch takes the port for its two parity columns, the front end stalls a cycle
  wire [BGN_CODE_IDX_W-1:0] fe_col_code;
  wire [BGN_COL_W-1:0] fe_col_idx;

  assign enc_col_code = disp_col_req ? disp_col_code : fe_col_code;
  assign enc_col_idx  = disp_col_req ? disp_col_idx : fe_col_idx;

  // FRONT END
  wire                    fe_buf_valid;
  wire                    buf_in_ready;
  wire [   BGN_ENC_W-1:0] fe_buf_data;
  wire                    solve_idle;
  wire                    fe_solve_start;
  wire [BGN_COL_BITS-1:0] fe_syn0;
  wire [BGN_COL_BITS-1:0] fe_syn1;
  wire [       CFG_W-1:0] fe_solve_cfg;
  wire [         Z_W-1:0] fe_solve_z;
  wire [   BGN_TAG_W-1:0] fe_solve_tag;
  wire                    fe_solve_err;
  wire [   BGN_ENC_W-1:0] fe_solve_tail;
  wire [     BEATS_W-1:0] fe_solve_tail_bits;
  wire                    fe_idle;

  bgn_enc_front #(
      .CFG_W(CFG_W)
  ) u_front (
      .clk                (clk),
      .rst_n              (rst_n),
      .disp_job_valid     (queue_job_valid),
      .fe_job_ready       (fe_job_ready),
      .disp_job_tag       (queue_job_tag),
      .disp_job_code      (queue_job_code),
      .disp_job_z         (queue_job_z),
      .disp_job_nb        (queue_job_nb),
      .disp_job_read_beats(queue_job_read_beats),
      .disp_job_crc_pos   (queue_job_crc_pos),
      .disp_job_extra     (queue_job_extra),
      .disp_job_data_beats(queue_job_data_beats),
      .disp_job_tail_bits (queue_job_tail_bits),
      .disp_job_cfg       (queue_job_cfg),
      .rd_data_valid      (dma_rd_data_valid),
      .fe_rd_ready        (enc_rd_data_ready),
      .rd_data            (dma_rd_data),
      .rd_data_err        (dma_rd_data_err),
      .fe_col_code        (fe_col_code),
      .fe_col_idx         (fe_col_idx),
      .disp_col_req       (disp_col_req),
      .reg_enc_col_desc   (reg_enc_col_desc),
      .fe_buf_valid       (fe_buf_valid),
      .buf_ready          (buf_in_ready),
      .fe_buf_data        (fe_buf_data),
      .solve_idle         (solve_idle),
      .fe_solve_start     (fe_solve_start),
      .fe_syn0            (fe_syn0),
      .fe_syn1            (fe_syn1),
      .fe_solve_cfg       (fe_solve_cfg),
      .fe_solve_z         (fe_solve_z),
      .fe_solve_tag       (fe_solve_tag),
      .fe_solve_err       (fe_solve_err),
      .fe_solve_tail      (fe_solve_tail),
      .fe_solve_tail_bits (fe_solve_tail_bits),
      .fe_idle            (fe_idle)
  );

  // PARITY SOLVE
  wire                    solve_valid;
  wire                    pack_release;
  wire [BGN_COL_BITS-1:0] solve_p0;
  wire [BGN_COL_BITS-1:0] solve_p1;
  wire [         Z_W-1:0] solve_z;
  wire [   BGN_TAG_W-1:0] solve_tag;
  wire                    solve_err;
  wire [   BGN_ENC_W-1:0] solve_tail;
  wire [     BEATS_W-1:0] solve_tail_bits;

  bgn_enc_solve u_solve (
      .clk               (clk),
      .rst_n             (rst_n),
      .fe_solve_start    (fe_solve_start),
      .fe_syn0           (fe_syn0),
      .fe_syn1           (fe_syn1),
      .fe_solve_z        (fe_solve_z),
      .fe_solve_tag      (fe_solve_tag),
      .fe_solve_err      (fe_solve_err),
      .fe_solve_tail     (fe_solve_tail),
      .fe_solve_tail_bits(fe_solve_tail_bits),
      .cfg_full          (fe_solve_cfg[CFG_FULL]),
      .cfg_coef_a        (fe_solve_cfg[CFG_COEF_A+:SYM_W]),
      .cfg_shift_a       (fe_solve_cfg[CFG_SHIFT_A+:Z_W]),
      .cfg_coef_b        (fe_solve_cfg[CFG_COEF_B+:SYM_W]),
      .cfg_shift_b       (fe_solve_cfg[CFG_SHIFT_B+:Z_W]),
      .cfg_coef_e        (fe_solve_cfg[CFG_COEF_E+:SYM_W]),
      .cfg_shift_e       (fe_solve_cfg[CFG_SHIFT_E+:Z_W]),
      .cfg_coef_ce       (fe_solve_cfg[CFG_COEF_CE+:SYM_W]),
      .cfg_shift_ce      (fe_solve_cfg[CFG_SHIFT_CE+:Z_W]),
      .cfg_loop_g        (fe_solve_cfg[CFG_LOOP_G+:SYM_W]),
      .cfg_loop_d        (fe_solve_cfg[CFG_LOOP_D+:Z_W]),
      .cfg_loop_l        (fe_solve_cfg[CFG_LOOP_L+:Z_W]),
      .solve_idle        (solve_idle),
      .solve_valid       (solve_valid),
      .pack_ready        (pack_release),
      .solve_p0          (solve_p0),
      .solve_p1          (solve_p1),
      .solve_z           (solve_z),
      .solve_tag         (solve_tag),
      .solve_err         (solve_err),
      .solve_tail        (solve_tail),
      .solve_tail_bits   (solve_tail_bits)
  );

  // PARITY PACKER
  wire                 pack_valid;
  wire                 pack_ready;
  wire [BGN_ENC_W-1:0] pack_data;
  wire                 pack_last;
  wire                 pack_err;

  bgn_enc_pack u_pack (
      .clk            (clk),
      .rst_n          (rst_n),
      .solve_valid    (solve_valid),
      .pack_release   (pack_release),
      .solve_p0       (solve_p0),
      .solve_p1       (solve_p1),
      .solve_z        (solve_z),
      .solve_err      (solve_err),
      .solve_tail     (solve_tail),
      .solve_tail_bits(solve_tail_bits),
      .pack_valid     (pack_valid),
      .pack_ready     (pack_ready),
      .pack_data      (pack_data),
      .pack_last      (pack_last),
      .pack_err       (pack_err)
  );

  // DATA BUFFER
  // Holds data beats while the parity of the frame ahead is solved and sent
  wire                 buf_out_valid;
  wire                 buf_out_ready;
  wire [BGN_ENC_W-1:0] buf_out_data;
  wire                 buf_empty;

  bgn_enc_buf #(
      .WIDTH (BGN_ENC_W),
      .DEPTH (BUF_DEPTH),
      .ADDR_W(BUF_ADDR_W)
  ) u_buf (
      .clk          (clk),
      .rst_n        (rst_n),
      .buf_in_valid (fe_buf_valid),
      .buf_in_ready (buf_in_ready),
      .buf_in_data  (fe_buf_data),
      .buf_out_valid(buf_out_valid),
      .buf_out_ready(buf_out_ready),
      .buf_out_data (buf_out_data),
      .buf_empty    (buf_empty)
  );

  // FRAME ORDER
  wire                 info_valid;
  wire                 info_pop;
  wire [   INFO_W-1:0] info_data;
  wire [INFO_ADDR_W:0] info_count;

  bgn_fifo #(
      .WIDTH (INFO_W),
      .DEPTH (INFO_DEPTH),
      .ADDR_W(INFO_ADDR_W)
  ) u_info (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(disp_info_valid),
      .fifo_in_ready(info_in_ready),
      .fifo_in_data({
        disp_info_frame_beats,
        disp_info_data_beats,
        disp_info_status,
        disp_info_tag,
        disp_info_frame
      }),
      .fifo_out_valid(info_valid),
      .fifo_out_ready(info_pop),
      .fifo_out_data(info_data),
      .fifo_count(info_count)
  );

  wire info_frame = info_data[BGN_INFO_FRAME_BIT];
  wire [BGN_TAG_W-1:0] info_tag = info_data[BGN_INFO_TAG_LSB+:BGN_TAG_W];
  wire [BGN_CPL_STATUS_W-1:0] info_status = info_data[BGN_INFO_STAT_LSB+:BGN_CPL_STATUS_W];
  wire [BEATS_W-1:0] info_data_beats = info_data[BGN_INFO_DATA_BEATS_LSB+:BEATS_W];

  // OUTPUT STAGE
  // Each frame takes its full data beats from the buffer and the rest from the packer
  reg [BEATS_W-1:0] data_sent_q;
  reg [1:0] skid_lasts_q;  // last beats waiting in the skid buffer

  wire skid_in_ready;
  wire skid_out_valid;
  wire [SKID_W-1:0] skid_out_data;
  wire cpl_in_ready;
  wire [CPL_ADDR_W:0] cpl_count;

  wire in_frame = info_valid && info_frame;
  wire from_buf = in_frame && (data_sent_q != info_data_beats);
  wire from_pack = in_frame && (data_sent_q == info_data_beats);

  // A frame ends only when its completion is sure of a place
  wire cpl_room = ({1'b0, cpl_count} + {2'b00, skid_lasts_q}) < CPL_DEPTH[CPL_ADDR_W+1:0];
  wire pack_go = !pack_last || cpl_room;

  // The outcome is sampled when the last beat is first offered and then held,
  // because a kill may arrive while the beat waits
  reg last_held_q;
  reg [BGN_CPL_STATUS_W-1:0] last_status_q;
  wire tag_killed = cmd_kill_mask[info_tag];
  wire tag_timeout = cmd_kill_timeout[info_tag];
  wire [BGN_CPL_STATUS_W-1:0] status_now = tag_killed ? (tag_timeout ? BGN_ST_TIMEOUT : BGN_ST_ABORTED) :
      pack_err ? BGN_ST_DMA_ERROR : BGN_ST_OK_ENCODE;
  wire [BGN_CPL_STATUS_W-1:0] frame_status = last_held_q ? last_status_q : status_now;
  wire frame_bad = (frame_status != BGN_ST_OK_ENCODE);

  wire skid_in_valid = (from_buf && buf_out_valid) || (from_pack && pack_valid && pack_go);
  wire skid_last = from_pack && pack_last;
  wire [BGN_ENC_W-1:0] skid_beat = from_buf ? buf_out_data : pack_data;
  wire [SKID_W-1:0] skid_in_data = {
    skid_last ? frame_status : BGN_ST_OK_ENCODE,
    skid_last,
    skid_last && frame_bad,
    info_tag,
    skid_beat
  };

  assign buf_out_ready = from_buf && skid_in_ready;
  assign pack_ready = from_pack && skid_in_ready && pack_go;

  wire frame_end = from_pack && pack_valid && pack_ready && pack_last;
  wire queued_cpl = info_valid && !info_frame && (skid_lasts_q == 2'd0) && cpl_in_ready;
  assign info_pop = frame_end || queued_cpl;

  wire stream_end = m_enc_tvalid && m_enc_tready && m_enc_tlast;
  wire last_offered = skid_in_valid && skid_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_held_q <= 1'b0;
    end else begin
      last_held_q <= last_offered && !skid_in_ready;
    end
  end

  always @(posedge clk) begin
    last_status_q <= frame_status;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_sent_q  <= {BEATS_W{1'b0}};
      skid_lasts_q <= 2'd0;
    end else begin
      if (frame_end) begin
        data_sent_q <= {BEATS_W{1'b0}};
      end else if (buf_out_valid && buf_out_ready) begin
        data_sent_q <= data_sent_q + 1'b1;
      end
      skid_lasts_q <= skid_lasts_q + {1'b0, frame_end} - {1'b0, stream_end};
    end
  end

  bgn_fifo #(
      .WIDTH (SKID_W),
      .DEPTH (SKID_DEPTH),
      .ADDR_W(SKID_ADDR_W)
  ) u_skid (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (skid_in_valid),
      .fifo_in_ready (skid_in_ready),
      .fifo_in_data  (skid_in_data),
      .fifo_out_valid(skid_out_valid),
      .fifo_out_ready(m_enc_tready),
      .fifo_out_data (skid_out_data),
      .fifo_count    ()
  );

  assign m_enc_tvalid = skid_out_valid;
  assign m_enc_tdata  = skid_out_data[0+:BGN_ENC_W];
  assign m_enc_tuser  = skid_out_data[BGN_ENC_W+:BGN_ENC_USER_W];
  assign m_enc_tlast  = skid_out_data[BGN_ENC_W+BGN_ENC_USER_W];
  wire [BGN_CPL_STATUS_W-1:0] stream_status = skid_out_data[BGN_ENC_W+BGN_ENC_USER_W+1+:BGN_CPL_STATUS_W];

  // COMPLETIONS
  wire cpl_out_valid;
  wire [CPL_FIFO_W-1:0] cpl_out_data;
  wire [CPL_FIFO_W-1:0] cpl_in_data = stream_end ?
      {stream_status, m_enc_tuser[BGN_TAG_W-1:0]} : {info_status, info_tag};

  bgn_fifo #(
      .WIDTH (CPL_FIFO_W),
      .DEPTH (CPL_DEPTH),
      .ADDR_W(CPL_ADDR_W)
  ) u_cpl (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (stream_end || queued_cpl),
      .fifo_in_ready (cpl_in_ready),
      .fifo_in_data  (cpl_in_data),
      .fifo_out_valid(cpl_out_valid),
      .fifo_out_ready(cmd_enc_cpl_ready),
      .fifo_out_data (cpl_out_data),
      .fifo_count    (cpl_count)
  );

  reg [BGN_CPL_W-1:0] cpl_word;
  always @(*) begin
    cpl_word = {BGN_CPL_W{1'b0}};
    cpl_word[BGN_CPL_TAG_LSB+:BGN_TAG_W] = cpl_out_data[0+:BGN_TAG_W];
    cpl_word[BGN_CPL_STATUS_LSB+:BGN_CPL_STATUS_W] = cpl_out_data[BGN_TAG_W+:BGN_CPL_STATUS_W];
    cpl_word[BGN_CPL_PATH_LSB+:BGN_CPL_PATH_W] = BGN_PATH_ENCODE;
  end

  assign enc_cpl_valid = cpl_out_valid;
  assign enc_cpl_data  = cpl_word;

  // IDLE
  reg idle_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= !disp_col_req && enc_job_ready && !queue_job_valid && fe_idle && solve_idle && !pack_valid &&
          (info_count == {(INFO_ADDR_W + 1) {1'b0}}) && buf_empty && !skid_out_valid &&
          !cpl_out_valid;
    end
  end

  assign enc_idle = idle_q;

endmodule
