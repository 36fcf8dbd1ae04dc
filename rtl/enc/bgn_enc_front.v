// Encoder front end: read beats, CRC insert, column gearbox and data syndromes.
`include "bgn_size.vh"

module bgn_enc_front #(
    parameter integer CFG_W = 64
) (
    input  wire                            clk,
    input  wire                            rst_n,
    // job from dispatch
    input  wire                            disp_job_valid,
    output wire                            fe_job_ready,
    input  wire [     `BGN_SIZE_TAG_W-1:0] disp_job_tag,
    input  wire [`BGN_SIZE_CODE_IDX_W-1:0] disp_job_code,
    input  wire [       `BGN_SIZE_Z_W-1:0] disp_job_z,
    input  wire [      `BGN_SIZE_NB_W-1:0] disp_job_nb,
    input  wire [   `BGN_SIZE_BEATS_W-1:0] disp_job_read_beats,
    input  wire [   `BGN_SIZE_BYTES_W-1:0] disp_job_crc_pos,
    input  wire                            disp_job_extra,
    input  wire [   `BGN_SIZE_BEATS_W-1:0] disp_job_data_beats,
    input  wire [                     7:0] disp_job_tail_bits,
    input  wire [               CFG_W-1:0] disp_job_cfg,         // carried to the solver untouched
    // read data
    input  wire                            rd_data_valid,
    output wire                            fe_rd_ready,
    input  wire [`BGN_SIZE_AXI_DATA_W-1:0] rd_data,
    input  wire                            rd_data_err,
    // column descriptor port
    output wire [`BGN_SIZE_CODE_IDX_W-1:0] fe_col_code,
    output wire [     `BGN_SIZE_COL_W-1:0] fe_col_idx,
    input  wire                            disp_col_req,         // dispatch owns the port this cycle
    input  wire [ `BGN_SIZE_COLDESC_W-1:0] reg_enc_col_desc,
    // data beats to the output buffer
    output wire                            fe_buf_valid,
    input  wire                            buf_ready,
    output wire [     `BGN_SIZE_ENC_W-1:0] fe_buf_data,
    // hand-off to the parity solver
    input  wire                            solve_idle,
    output wire                            fe_solve_start,
    output wire [  `BGN_SIZE_COL_BITS-1:0] fe_syn0,
    output wire [  `BGN_SIZE_COL_BITS-1:0] fe_syn1,
    output wire [               CFG_W-1:0] fe_solve_cfg,
    output wire [       `BGN_SIZE_Z_W-1:0] fe_solve_z,
    output wire [     `BGN_SIZE_TAG_W-1:0] fe_solve_tag,
    output wire                            fe_solve_err,
    output wire [     `BGN_SIZE_ENC_W-1:0] fe_solve_tail,
    output wire [                     7:0] fe_solve_tail_bits,
    output wire                            fe_idle
);

  `include "bgn_defs.vh"

  localparam integer BEAT_W = BGN_ENC_W;
  localparam integer BEAT_BYTES = BEAT_W / 8;
  localparam integer COL_W = BGN_COL_BITS;
  localparam integer POS_W = 9;  // bit position in a beat, 0..256
  localparam integer COUNT_W = $clog2(COL_W + 1);
  // Bits in the column register. The count is kept wider than a beat position, since a column
  // word can be narrower than a beat.
  localparam integer FILL_W = (COUNT_W > POS_W) ? COUNT_W : POS_W + 1;
  localparam integer BEATS_W = BGN_BEATS_W;
  localparam integer CRC_W = 32;
  localparam integer ACC_LATENCY = 3;  // bgn_col_acc, column in to syndrome out

  // JOB CONTEXT
  reg                       active_q;
  reg  [     BGN_TAG_W-1:0] tag_q;
  reg  [BGN_CODE_IDX_W-1:0] code_q;
  reg  [       BGN_Z_W-1:0] z_q;
  reg  [      BGN_NB_W-1:0] last_col_q;  // Nb - 3
  reg  [        FILL_W-1:0] col_bits_q;  // 6Z
  reg  [       BEATS_W-1:0] read_beats_q;
  reg  [   BGN_BYTES_W-1:0] crc_pos_q;
  reg                       extra_q;
  reg  [       BEATS_W-1:0] full_beats_q;
  reg  [       BEATS_W-1:0] tail_bits_q;
  reg  [         CFG_W-1:0] cfg_q;

  wire                      job_done;
  wire                      job_load = disp_job_valid && fe_job_ready;
  wire [        FILL_W-1:0] job_z_wide = {{(FILL_W - BGN_Z_W) {1'b0}}, disp_job_z};
  wire [       BEATS_W-1:0] job_tail_beat = {{(BEATS_W - 1) {1'b0}}, disp_job_tail_bits != 8'd0};

  assign fe_job_ready = !active_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (job_load) begin
      active_q <= 1'b1;
    end else if (job_done) begin
      active_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (job_load) begin
      tag_q        <= disp_job_tag;
      code_q       <= disp_job_code;
      z_q          <= disp_job_z;
      last_col_q   <= disp_job_nb - 6'd3;
      col_bits_q   <= (job_z_wide << 2) + (job_z_wide << 1);
      read_beats_q <= disp_job_read_beats;
      crc_pos_q    <= disp_job_crc_pos;
      extra_q      <= disp_job_extra;
      full_beats_q <= disp_job_data_beats - job_tail_beat;
      tail_bits_q  <= disp_job_tail_bits;
      cfg_q        <= disp_job_cfg;
    end
  end

  // READ BEAT AND CRC
  reg  [    BEATS_W-1:0] rd_count_q;
  reg  [      CRC_W-1:0] crc_q;
  reg                    err_q;
  reg                    extra_pend_q;
  reg  [      CRC_W-1:0] extra_data_q;
  reg                    beat_valid_q;
  reg  [     BEAT_W-1:0] beat_data_q;

  wire                   beat_take;
  wire                   beat_free = !beat_valid_q || beat_take;
  wire                   rd_last = (rd_count_q == read_beats_q - 1'b1);
  wire [BGN_BYTES_W-1:0] rd_bytes = rd_last ? crc_pos_q : BEAT_BYTES[5:0];
  wire [      CRC_W-1:0] crc_seed = (rd_count_q == {BEATS_W{1'b0}}) ? {CRC_W{1'b1}} : crc_q;
  wire [      CRC_W-1:0] crc_next;
  reg  [     BEAT_W-1:0] rd_masked;

  assign fe_rd_ready = active_q && (rd_count_q != read_beats_q) && beat_free && !extra_pend_q;
  wire rd_take = rd_data_valid && fe_rd_ready;

  // Bytes past the buffer in the last read beat are zeroed before the CRC
  integer byte_index;
  always @(*) begin
    for (byte_index = 0; byte_index < BEAT_BYTES; byte_index = byte_index + 1) begin
      rd_masked[byte_index*8+:8] = (byte_index < rd_bytes) ? rd_data[byte_index*8+:8] : 8'd0;
    end
  end

  bgn_crc32c_256 u_crc (
      .crc_in   (crc_seed),
      .crc_data (rd_masked),
      .crc_bytes(rd_bytes),
      .crc_out  (crc_next)
  );

  // The CRC lands right after the last read byte and may run into one more beat
  wire [BEAT_W+CRC_W-1:0] crc_placed = {{BEAT_W{1'b0}}, ~crc_next} << {crc_pos_q, 3'b000};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_count_q   <= {BEATS_W{1'b0}};
      err_q        <= 1'b0;
      extra_pend_q <= 1'b0;
      beat_valid_q <= 1'b0;
    end else begin
      if (job_load) begin
        rd_count_q <= {BEATS_W{1'b0}};
        err_q      <= 1'b0;
      end else if (rd_take) begin
        rd_count_q <= rd_count_q + 1'b1;
        err_q      <= err_q || rd_data_err;
      end

      if (rd_take && rd_last && extra_q) begin
        extra_pend_q <= 1'b1;
      end else if (extra_pend_q && beat_free) begin
        extra_pend_q <= 1'b0;
      end

      if (rd_take || (extra_pend_q && beat_free)) begin
        beat_valid_q <= 1'b1;
      end else if (beat_take) begin
        beat_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_take) begin
      crc_q       <= crc_next;
      beat_data_q <= rd_last ? rd_masked | crc_placed[BEAT_W-1:0] : rd_masked;
      if (rd_last) begin
        extra_data_q <= crc_placed[BEAT_W+:CRC_W];
      end
    end else if (extra_pend_q && beat_free) begin
      beat_data_q <= {{(BEAT_W - CRC_W) {1'b0}}, extra_data_q};
    end
  end

  // COLUMN GEARBOX
  // Beats are cut into 6Z-bit column words. A beat that ends one column starts
  // the next with its remaining bits; only below Z = 43 can one beat fill two
  // columns, and then it is held for a second cycle.
  reg [COL_W-1:0] col_q;
  reg [FILL_W-1:0] fill_q;
  reg [POS_W-1:0] pos_q;
  reg [BGN_NB_W-1:0] col_idx_q;
  reg col_first_q;
  reg [BEATS_W-1:0] beat_count_q;
  reg desc_ok_q;
  reg handoff_pend_q;

  wire [POS_W-1:0] avail = 9'd256 - pos_q;
  wire [FILL_W-1:0] avail_wide = {{(FILL_W - POS_W) {1'b0}}, avail};
  wire [FILL_W-1:0] need = col_bits_q - fill_q;
  wire [BEAT_W-1:0] chunk = beat_data_q >> pos_q;
  wire [COL_W-1:0] chunk_placed;
  wire [COL_W-1:0] chunk_rest;  // bits after the column that ends in this beat
  wire [COL_W-1:0] col_merged = (fill_q == {FILL_W{1'b0}}) ? chunk_placed : col_q | chunk_placed;
  wire col_complete = (avail_wide >= need);
  wire [POS_W-1:0] spill = avail - need[POS_W-1:0];
  wire [FILL_W-1:0] spill_wide = {{(FILL_W - POS_W) {1'b0}}, spill};
  wire spill_fits = (spill_wide < col_bits_q);
  wire col_last = (col_idx_q == last_col_q);
  wire beat_push = (beat_count_q < full_beats_q);

  // A column word narrower than a beat takes the low bits of the shifted beat
  generate
    if (COL_W >= BEAT_W) begin : g_wide_col
      assign chunk_placed = {{(COL_W - BEAT_W) {1'b0}}, chunk} << fill_q;
      assign chunk_rest   = {{(COL_W - BEAT_W) {1'b0}}, chunk >> need[POS_W-1:0]};
    end else begin : g_narrow_col
      wire [BEAT_W-1:0] chunk_shifted = chunk << fill_q;
      wire [BEAT_W-1:0] chunk_tail = chunk >> need[POS_W-1:0];
      wire narrow_unused = ^{chunk_shifted[BEAT_W-1:COL_W], chunk_tail[BEAT_W-1:COL_W]};
      assign chunk_placed = chunk_shifted[COL_W-1:0];
      assign chunk_rest   = chunk_tail[COL_W-1:0];
    end
  endgenerate

  // A beat is kept only when its remainder fills a whole column by itself
  wire beat_keep = col_complete && !col_last && !spill_fits;
  wire emit_ok = desc_ok_q && (!col_last || (solve_idle && !handoff_pend_q));
  wire gear_go = beat_valid_q && active_q && (!col_complete || emit_ok) &&
      (beat_keep || !beat_push || buf_ready);
  wire col_emit = gear_go && col_complete;

  assign beat_take = gear_go && !beat_keep;
  assign job_done  = col_emit && col_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q       <= {FILL_W{1'b0}};
      pos_q        <= {POS_W{1'b0}};
      col_idx_q    <= {BGN_NB_W{1'b0}};
      col_first_q  <= 1'b0;
      beat_count_q <= {BEATS_W{1'b0}};
      desc_ok_q    <= 1'b0;
    end else begin
      desc_ok_q <= !disp_col_req;

      if (job_load) begin
        col_first_q  <= 1'b1;
        beat_count_q <= {BEATS_W{1'b0}};
      end else begin
        if (col_emit) begin
          col_first_q <= 1'b0;
        end
        if (beat_take) begin
          beat_count_q <= beat_count_q + 1'b1;
        end
      end

      if (gear_go) begin
        if (!col_complete) begin
          fill_q <= fill_q + avail_wide;
          pos_q  <= {POS_W{1'b0}};
        end else if (col_last) begin
          fill_q    <= {FILL_W{1'b0}};
          pos_q     <= {POS_W{1'b0}};
          col_idx_q <= {BGN_NB_W{1'b0}};
        end else begin
          col_idx_q <= col_idx_q + 1'b1;
          if (beat_keep) begin
            fill_q <= {FILL_W{1'b0}};
            pos_q  <= pos_q + need[POS_W-1:0];
          end else begin
            fill_q <= spill_wide;
            pos_q  <= {POS_W{1'b0}};
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (gear_go) begin
      col_q <= col_complete ? chunk_rest : col_merged;
    end
  end

  // Descriptors are read one cycle ahead, for the column held in the next cycle
  assign fe_col_code = job_load ? disp_job_code : code_q;
  assign fe_col_idx = col_emit ? (col_last ? {BGN_NB_W{1'b0}} : col_idx_q + 1'b1) : col_idx_q;

  assign fe_buf_valid = beat_valid_q && active_q && !beat_keep && beat_push &&
      (!col_complete || emit_ok);
  assign fe_buf_data = beat_data_q;

  // SYNDROME ACCUMULATOR
  bgn_col_acc #(
      .LANES(BGN_Z_MAX)
  ) u_acc (
      .clk      (clk),
      .rst_n    (rst_n),
      .acc_clear(col_emit && col_first_q),
      .acc_valid(col_emit),
      .acc_col  (col_merged),
      .acc_desc (reg_enc_col_desc),
      .acc_z    (z_q),
      .acc_syn0 (fe_syn0),
      .acc_syn1 (fe_syn1)
  );

  // SOLVER HAND-OFF
  // The last column is held back while the solver is busy, so the syndromes
  // can be taken in the one cycle they are complete
  reg [ACC_LATENCY-1:0] done_pipe_q;
  reg [      CFG_W-1:0] handoff_cfg_q;
  reg [    BGN_Z_W-1:0] handoff_z_q;
  reg [  BGN_TAG_W-1:0] handoff_tag_q;
  reg                   handoff_err_q;
  reg [     BEAT_W-1:0] handoff_tail_q;
  reg [    BEATS_W-1:0] handoff_tail_bits_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_pipe_q    <= {ACC_LATENCY{1'b0}};
      handoff_pend_q <= 1'b0;
    end else begin
      done_pipe_q <= {done_pipe_q[ACC_LATENCY-2:0], job_done};
      if (job_done) begin
        handoff_pend_q <= 1'b1;
      end else if (fe_solve_start) begin
        handoff_pend_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (job_done) begin
      handoff_cfg_q       <= cfg_q;
      handoff_z_q         <= z_q;
      handoff_tag_q       <= tag_q;
      handoff_err_q       <= err_q;
      handoff_tail_q      <= (tail_bits_q != 8'd0) ? beat_data_q : {BEAT_W{1'b0}};
      handoff_tail_bits_q <= tail_bits_q;
    end
  end

  assign fe_solve_start     = done_pipe_q[ACC_LATENCY-1];
  assign fe_solve_cfg       = handoff_cfg_q;
  assign fe_solve_z         = handoff_z_q;
  assign fe_solve_tag       = handoff_tag_q;
  assign fe_solve_err       = handoff_err_q;
  assign fe_solve_tail      = handoff_tail_q;
  assign fe_solve_tail_bits = handoff_tail_bits_q;

  assign fe_idle            = !active_q && !handoff_pend_q;

endmodule
