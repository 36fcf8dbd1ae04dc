// Command stream parser: header checks, beat counting and parser completions.
`include "bgn_size.vh"

module bgn_cmd_parser (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    s_cmd_tvalid,
    output wire                                    s_cmd_tready,
    input  wire [             `BGN_SIZE_CMD_W-1:0] s_cmd_tdata,
    input  wire                                    s_cmd_tlast,
    input  wire                                    pwr_cmd_close,
    input  wire [             `BGN_SIZE_CODES-1:0] reg_code_valid,
    input  wire [         `BGN_SIZE_Z_TABLE_W-1:0] reg_code_z,
    input  wire [        `BGN_SIZE_NB_TABLE_W-1:0] reg_code_nb,
    input  wire [              `BGN_SIZE_TAGS-1:0] trk_active,
    input  wire [              `BGN_SIZE_TAGS-1:0] trk_kill_mask,
    input  wire [              `BGN_SIZE_TAGS-1:0] trk_kill_timeout,
    input  wire [              `BGN_SIZE_PAGE_W:0] pool_free_count,
    input  wire [            `BGN_SIZE_PAGE_W-1:0] pool_alloc_page,
    output wire                                    prs_alloc_valid,
    output wire [             `BGN_SIZE_TAG_W-1:0] prs_alloc_tag,
    output wire [        `BGN_SIZE_CODE_IDX_W-1:0] prs_alloc_code,
    output wire                                    prs_start,
    output wire [      `BGN_SIZE_JOB_PAGE_LSB-1:0] prs_start_job,
    output wire                                    prs_take,
    output wire                                    prs_hard_done,
    output wire [            `BGN_SIZE_PAGE_W-1:0] prs_hard_page,
    output wire                                    prs_loaded,
    output wire [          3*`BGN_SIZE_PAGE_W-1:0] prs_loaded_pages,
    output wire                                    prs_enc_valid,
    output wire [      `BGN_SIZE_JOB_PAGE_LSB-1:0] prs_enc_job,
    output wire [             `BGN_SIZE_PAGES-1:0] prs_page_free_mask,
    output wire                                    prs_abort_valid,
    output wire [             `BGN_SIZE_TAG_W-1:0] prs_abort_tag,
    output wire                                    prs_dup_tag,
    output wire                                    prs_cpl_commit,
    output wire [             `BGN_SIZE_TAG_W-1:0] prs_cpl_commit_tag,
    output wire                                    prs_cpl_valid,
    output wire [             `BGN_SIZE_CPL_W-1:0] prs_cpl_data,
    output wire                                    prs_hdr_fire,
    output wire                                    prs_hdr_idle,
    output wire                                    gbx_beat_valid,
    output wire                                    gbx_beat_syn,
    output wire [             `BGN_SIZE_CMD_W-1:0] gbx_beat_data,
    output wire [$clog2(`BGN_SIZE_COL_BITS+1)-1:0] gbx_beat_fill,
    output wire [                             7:0] gbx_beat_rem,
    output wire                                    gbx_beat_end,
    output wire [             `BGN_SIZE_COL_W-1:0] gbx_beat_col,
    output wire                                    gbx_beat_first,
    output wire                                    gbx_beat_last,
    output wire [            `BGN_SIZE_PAGE_W-1:0] gbx_beat_page,
    output wire [        `BGN_SIZE_CODE_IDX_W-1:0] gbx_beat_code,
    output wire [               `BGN_SIZE_Z_W-1:0] gbx_beat_z
);

  `include "bgn_defs.vh"

  localparam [1:0] ST_HEADER = 2'd0;
  localparam [1:0] ST_DATA = 2'd1;
  localparam [1:0] ST_DRAIN = 2'd2;

  localparam integer FILL_W = $clog2(BGN_COL_BITS + 1);  // column word bits, 6Z
  localparam [FILL_W-1:0] BEAT_BITS = BGN_CMD_W[FILL_W-1:0];

  // STATE
  reg  [                 1:0] prs_state_q;
  reg  [       BGN_TAG_W-1:0] prs_tag_q;
  reg  [      BGN_PAGE_W-1:0] prs_page_q;  // page of the plane being loaded
  reg  [      BGN_PAGE_W-1:0] prs_hard_q;
  reg  [      BGN_PAGE_W-1:0] prs_page_a_q;
  reg  [       BGN_PAGES-1:0] prs_taken_q;  // pages taken by the frame
  reg                         prs_soft_q;
  reg  [                 1:0] prs_plane_q;
  reg  [  BGN_CODE_IDX_W-1:0] prs_code_q;
  reg  [         BGN_Z_W-1:0] prs_z_q;
  reg  [          FILL_W-1:0] prs_width_q;
  reg  [       BGN_COL_W-1:0] prs_last_col_q;
  reg  [          FILL_W-1:0] prs_fill_q;
  reg  [       BGN_COL_W-1:0] prs_col_q;
  reg                         prs_owed_q;  // a completion is due at TLAST
  reg  [BGN_CPL_STATUS_W-1:0] prs_owed_status_q;

  // COMPLETION AND EVENT REGISTERS
  reg                         prs_cpl_valid_q;
  reg  [       BGN_TAG_W-1:0] prs_cpl_tag_q;
  reg  [BGN_CPL_STATUS_W-1:0] prs_cpl_status_q;
  reg                         prs_dup_q;

  // HEADER FIELDS
  wire [    BGN_HDR_OP_W-1:0] hdr_op = s_cmd_tdata[BGN_HDR_OP_LSB+:BGN_HDR_OP_W];
  wire [       BGN_TAG_W-1:0] hdr_tag = s_cmd_tdata[BGN_HDR_TAG_LSB+:BGN_TAG_W];
  wire [  BGN_CODE_IDX_W-1:0] hdr_code = s_cmd_tdata[BGN_HDR_CODE_LSB+:BGN_CODE_IDX_W];
  wire [       BGN_DIE_W-1:0] hdr_die = s_cmd_tdata[BGN_HDR_DIE_LSB+:BGN_DIE_W];
  wire [  BGN_BUF_ADDR_W-1:0] hdr_addr = s_cmd_tdata[BGN_HDR_ADDR_LSB+5+:BGN_BUF_ADDR_W];
  wire [         BGN_Z_W-1:0] hdr_z = reg_code_z[hdr_code*BGN_Z_W+:BGN_Z_W];
  wire [        BGN_NB_W-1:0] hdr_nb = reg_code_nb[hdr_code*BGN_NB_W+:BGN_NB_W];
  wire [          FILL_W-1:0] hdr_z_wide = {{(FILL_W - BGN_Z_W) {1'b0}}, hdr_z};

  wire                        hdr_is_hard = (hdr_op == BGN_OP_DECODE_HARD);
  wire                        hdr_is_soft = (hdr_op == BGN_OP_DECODE_SOFT);
  wire                        hdr_is_encode = (hdr_op == BGN_OP_ENCODE);
  wire                        hdr_is_abort = (hdr_op == BGN_OP_ABORT);

  wire                        hdr_op_built = hdr_is_hard || hdr_is_soft || hdr_is_encode;
  wire                        hdr_is_decode = hdr_is_hard || hdr_is_soft;
  wire                        hdr_dup = !hdr_is_abort && trk_active[hdr_tag];
  reg  [BGN_CPL_STATUS_W-1:0] hdr_status;  // OK_FAST stands for no error

  // A decode header must be followed by data beats, an encode header must not
  always @(*) begin
    if (!hdr_op_built) begin
      hdr_status = BGN_ST_OPCODE_ERROR;
    end else if (!reg_code_valid[hdr_code]) begin
      hdr_status = BGN_ST_CODE_ERROR;
    end else if (s_cmd_tlast != hdr_is_encode) begin
      hdr_status = BGN_ST_LENGTH_ERROR;
    end else begin
      hdr_status = BGN_ST_OK_FAST;
    end
  end

  // HANDSHAKE
  // Ready is gated by the synchronized reset, so no header is taken before
  // the second edge after reset release.
  wire prs_at_header = (prs_state_q == ST_HEADER);
  wire prs_pages_ok = hdr_is_soft ? (pool_free_count >= 4'd3)
      : (!hdr_is_hard || (pool_free_count != 4'd0));
  wire prs_hdr_open = !pwr_cmd_close && prs_pages_ok;
  assign s_cmd_tready = rst_n && (!prs_at_header || prs_hdr_open);

  wire beat_fire = s_cmd_tvalid && s_cmd_tready;
  wire hdr_fire = beat_fire && prs_at_header;
  wire hdr_accept = hdr_fire && !hdr_is_abort && !hdr_dup;
  wire hdr_good = hdr_accept && (hdr_status == BGN_ST_OK_FAST);
  wire hdr_start = hdr_good && hdr_is_decode;
  wire hdr_enc = hdr_good && hdr_is_encode;
  wire hdr_error = hdr_accept && (hdr_status != BGN_ST_OK_FAST);

  // DATA BEATS
  wire data_fire = beat_fire && (prs_state_q == ST_DATA);
  wire drain_fire = beat_fire && (prs_state_q == ST_DRAIN);
  wire [FILL_W-1:0] col_rem = prs_width_q - prs_fill_q;
  wire col_end = (col_rem <= BEAT_BITS);
  wire col_last = (prs_col_q == prs_last_col_q);
  wire plane_end = col_end && col_last;
  wire plane_final = !prs_soft_q || (prs_plane_q == 2'd2);
  wire job_killed = trk_kill_mask[prs_tag_q];
  wire job_good_end = plane_end && s_cmd_tlast && plane_final && !job_killed;
  wire plane_next = plane_end && !s_cmd_tlast && !plane_final && !job_killed;
  wire plane_adv = data_fire && plane_next;
  wire job_fail = data_fire && (plane_end || s_cmd_tlast) && !job_good_end && !plane_next;
  wire [BGN_CPL_STATUS_W-1:0] kill_status = trk_kill_timeout[prs_tag_q] ? BGN_ST_TIMEOUT : BGN_ST_ABORTED;

  // COMPLETION DECISION
  reg cpl_now;
  reg [BGN_CPL_STATUS_W-1:0] cpl_now_status;

  always @(*) begin
    cpl_now        = 1'b0;
    cpl_now_status = BGN_ST_OK_FAST;
    if (hdr_error && s_cmd_tlast) begin
      cpl_now        = 1'b1;
      cpl_now_status = hdr_status;
    end else if (job_fail && s_cmd_tlast) begin
      cpl_now        = 1'b1;
      cpl_now_status = job_killed ? kill_status : BGN_ST_LENGTH_ERROR;
    end else if (drain_fire && s_cmd_tlast && prs_owed_q) begin
      cpl_now        = 1'b1;
      cpl_now_status = job_killed ? kill_status : prs_owed_status_q;
    end
  end

  // STATE MACHINE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_state_q       <= ST_HEADER;
      prs_tag_q         <= {BGN_TAG_W{1'b0}};
      prs_page_q        <= {BGN_PAGE_W{1'b0}};
      prs_hard_q        <= {BGN_PAGE_W{1'b0}};
      prs_page_a_q      <= {BGN_PAGE_W{1'b0}};
      prs_taken_q       <= {BGN_PAGES{1'b0}};
      prs_soft_q        <= 1'b0;
      prs_plane_q       <= 2'd0;
      prs_code_q        <= {BGN_CODE_IDX_W{1'b0}};
      prs_z_q           <= {BGN_Z_W{1'b0}};
      prs_width_q       <= {FILL_W{1'b0}};
      prs_last_col_q    <= {BGN_COL_W{1'b0}};
      prs_fill_q        <= {FILL_W{1'b0}};
      prs_col_q         <= {BGN_COL_W{1'b0}};
      prs_owed_q        <= 1'b0;
      prs_owed_status_q <= BGN_ST_OK_FAST;
    end else begin
      case (prs_state_q)
        ST_HEADER: begin
          if (hdr_fire) begin
            prs_tag_q         <= hdr_tag;
            prs_owed_q        <= hdr_error;
            prs_owed_status_q <= hdr_status;
            if (hdr_start) begin
              prs_state_q    <= ST_DATA;
              prs_page_q     <= pool_alloc_page;
              prs_hard_q     <= pool_alloc_page;
              prs_taken_q    <= {{(BGN_PAGES - 1) {1'b0}}, 1'b1} << pool_alloc_page;
              prs_soft_q     <= hdr_is_soft;
              prs_plane_q    <= 2'd0;
              prs_code_q     <= hdr_code;
              prs_z_q        <= hdr_z;
              prs_width_q    <= (hdr_z_wide << 2) + (hdr_z_wide << 1);
              prs_last_col_q <= hdr_nb - 1'b1;
              prs_fill_q     <= {FILL_W{1'b0}};
              prs_col_q      <= {BGN_COL_W{1'b0}};
            end else if (!s_cmd_tlast) begin
              prs_state_q <= ST_DRAIN;
            end
          end
        end
        ST_DATA: begin
          if (data_fire) begin
            if (plane_next) begin
              prs_fill_q  <= {FILL_W{1'b0}};
              prs_col_q   <= {BGN_COL_W{1'b0}};
              prs_plane_q <= prs_plane_q + 2'd1;
              prs_page_q  <= pool_alloc_page;
              prs_taken_q <= prs_taken_q | ({{(BGN_PAGES - 1) {1'b0}}, 1'b1} << pool_alloc_page);
              if (prs_plane_q == 2'd0) begin
                prs_page_a_q <= pool_alloc_page;
              end
            end else if (col_end) begin
              prs_fill_q <= BEAT_BITS - col_rem;
              prs_col_q  <= prs_col_q + 1'b1;
            end else begin
              prs_fill_q <= prs_fill_q + BEAT_BITS;
            end
            if (job_good_end || (job_fail && s_cmd_tlast)) begin
              prs_state_q <= ST_HEADER;
            end else if (job_fail) begin
              prs_state_q       <= ST_DRAIN;
              prs_owed_q        <= 1'b1;
              prs_owed_status_q <= BGN_ST_LENGTH_ERROR;
            end
          end
        end
        default: begin
          if (drain_fire && s_cmd_tlast) begin
            prs_state_q <= ST_HEADER;
            prs_owed_q  <= 1'b0;
          end
        end
      endcase
    end
  end

  // COMPLETION AND EVENT OUTPUTS
  wire [BGN_TAG_W-1:0] cpl_now_tag = prs_at_header ? hdr_tag : prs_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_cpl_valid_q  <= 1'b0;
      prs_cpl_tag_q    <= {BGN_TAG_W{1'b0}};
      prs_cpl_status_q <= BGN_ST_OK_FAST;
      prs_dup_q        <= 1'b0;
    end else begin
      prs_cpl_valid_q <= cpl_now;
      if (cpl_now) begin
        prs_cpl_tag_q    <= cpl_now_tag;
        prs_cpl_status_q <= cpl_now_status;
      end
      prs_dup_q <= hdr_fire && hdr_dup;
    end
  end

  assign prs_cpl_commit = cpl_now;
  assign prs_cpl_commit_tag = cpl_now_tag;
  assign prs_cpl_valid = prs_cpl_valid_q;
  assign prs_cpl_data = {
    {(BGN_CPL_W - BGN_CPL_PATH_LSB - BGN_CPL_PATH_W) {1'b0}},
    BGN_PATH_PARSER,
    prs_cpl_status_q,
    {(BGN_CPL_STATUS_LSB - BGN_TAG_W) {1'b0}},
    prs_cpl_tag_q
  };
  assign prs_dup_tag = prs_dup_q;

  // TRACKER AND POOL REQUESTS
  assign prs_alloc_valid = hdr_accept;
  assign prs_alloc_tag = hdr_tag;
  assign prs_alloc_code = hdr_code;
  assign prs_abort_valid = hdr_fire && hdr_is_abort;
  assign prs_abort_tag = hdr_tag;
  assign prs_start = hdr_start;
  assign prs_start_job = {
    hdr_addr, hdr_die, hdr_code, hdr_is_soft ? BGN_KIND_SOFT : BGN_KIND_HARD, hdr_tag
  };
  assign prs_take = hdr_start || plane_adv;

  // The hard plane of a soft frame is complete once plane A starts, and its
  // stream syndrome answer is then on its way.
  assign prs_hard_done = plane_adv && (prs_plane_q == 2'd0);
  assign prs_hard_page = prs_hard_q;
  assign prs_loaded = data_fire && job_good_end && prs_soft_q;
  assign prs_loaded_pages = {prs_page_q, prs_page_a_q, prs_hard_q};
  assign prs_enc_valid = hdr_enc;
  assign prs_enc_job = {hdr_addr, hdr_die, hdr_code, BGN_KIND_ENCODE, hdr_tag};
  assign prs_page_free_mask = job_fail ? prs_taken_q : {BGN_PAGES{1'b0}};
  assign prs_hdr_fire = hdr_fire;
  assign prs_hdr_idle = prs_at_header;

  // GEARBOX BEAT
  // The beat that ends a failed job is not written, so no column of that
  // page reaches the stream syndrome as a last column.
  assign gbx_beat_valid = data_fire && !job_fail;
  assign gbx_beat_syn = (prs_plane_q == 2'd0);
  assign gbx_beat_data = s_cmd_tdata;
  assign gbx_beat_fill = prs_fill_q;
  assign gbx_beat_rem = col_rem[7:0];
  assign gbx_beat_end = col_end;
  assign gbx_beat_col = prs_col_q;
  assign gbx_beat_first = (prs_col_q == {BGN_COL_W{1'b0}});
  assign gbx_beat_last = col_last;
  assign gbx_beat_page = prs_page_q;
  assign gbx_beat_code = prs_code_q;
  assign gbx_beat_z = prs_z_q;

endmodule
