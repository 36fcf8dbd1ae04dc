// Input gearbox from 128-bit beats to column words.
`include "bgn_size.vh"

module bgn_cmd_gearbox (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    gbx_beat_valid,
    input  wire                                    gbx_beat_syn,
    input  wire [             `BGN_SIZE_CMD_W-1:0] gbx_beat_data,
    input  wire [$clog2(`BGN_SIZE_COL_BITS+1)-1:0] gbx_beat_fill,
    input  wire [                             7:0] gbx_beat_rem,
    input  wire                                    gbx_beat_end,
    input  wire [             `BGN_SIZE_COL_W-1:0] gbx_beat_col,
    input  wire                                    gbx_beat_first,
    input  wire                                    gbx_beat_last,
    input  wire [            `BGN_SIZE_PAGE_W-1:0] gbx_beat_page,
    input  wire [        `BGN_SIZE_CODE_IDX_W-1:0] gbx_beat_code,
    input  wire [               `BGN_SIZE_Z_W-1:0] gbx_beat_z,
    output wire                                    cmd_col_valid,
    output wire                                    cmd_col_first,
    output wire                                    cmd_col_last,
    output wire [             `BGN_SIZE_COL_W-1:0] cmd_col_idx,
    output wire [            `BGN_SIZE_PAGE_W-1:0] cmd_col_page,
    output wire [        `BGN_SIZE_CODE_IDX_W-1:0] cmd_col_code,
    output wire [          `BGN_SIZE_COL_BITS-1:0] cmd_col_data,
    output wire                                    gbx_wr_en,
    output wire [            `BGN_SIZE_PAGE_W-1:0] gbx_wr_page,
    output wire [             `BGN_SIZE_COL_W-1:0] gbx_wr_col,
    output wire [          `BGN_SIZE_COL_BITS-1:0] gbx_wr_data
);

  `include "bgn_defs.vh"

  localparam integer PAD_W = BGN_COL_BITS - BGN_CMD_W;
  localparam integer FILL_W = $clog2(BGN_COL_BITS + 1);

  // BEAT STAGE
  reg                       gbx_valid_s1;
  reg                       gbx_syn_s1;
  reg  [     BGN_CMD_W-1:0] gbx_data_s1;
  reg  [        FILL_W-1:0] gbx_fill_s1;
  reg  [               7:0] gbx_rem_s1;
  reg                       gbx_end_s1;
  reg  [     BGN_COL_W-1:0] gbx_col_s1;
  reg                       gbx_first_s1;
  reg                       gbx_last_s1;
  reg  [    BGN_PAGE_W-1:0] gbx_page_s1;
  reg  [BGN_CODE_IDX_W-1:0] gbx_code_s1;
  reg  [       BGN_Z_W-1:0] gbx_z_s1;

  // COLUMN STAGE
  reg  [  BGN_COL_BITS-1:0] gbx_acc_q;  // column being filled
  reg                       gbx_valid_s2;
  reg                       gbx_syn_s2;
  reg  [  BGN_COL_BITS-1:0] gbx_word_s2;
  reg  [     BGN_COL_W-1:0] gbx_col_s2;
  reg                       gbx_first_s2;
  reg                       gbx_last_s2;
  reg  [    BGN_PAGE_W-1:0] gbx_page_s2;
  reg  [BGN_CODE_IDX_W-1:0] gbx_code_s2;

  wire [  BGN_COL_BITS-1:0] gbx_lane_mask;
  wire [  BGN_COL_BITS-1:0] gbx_low;
  wire [  BGN_COL_BITS-1:0] gbx_word;
  wire [     BGN_CMD_W-1:0] gbx_high;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gbx_valid_s1 <= 1'b0;
    end else begin
      gbx_valid_s1 <= gbx_beat_valid;
    end
  end

  always @(posedge clk) begin
    if (gbx_beat_valid) begin
      gbx_data_s1  <= gbx_beat_data;
      gbx_syn_s1   <= gbx_beat_syn;
      gbx_fill_s1  <= gbx_beat_fill;
      gbx_rem_s1   <= gbx_beat_rem;
      gbx_end_s1   <= gbx_beat_end;
      gbx_col_s1   <= gbx_beat_col;
      gbx_first_s1 <= gbx_beat_first;
      gbx_last_s1  <= gbx_beat_last;
      gbx_page_s1  <= gbx_beat_page;
      gbx_code_s1  <= gbx_beat_code;
      gbx_z_s1     <= gbx_beat_z;
    end
  end

  // SHIFT AND MERGE
  genvar lane;
  generate
    for (lane = 0; lane < BGN_Z_MAX; lane = lane + 1) begin : g_lane_mask
      assign gbx_lane_mask[lane*BGN_GF_BITS+:BGN_GF_BITS] = {BGN_GF_BITS{(lane < gbx_z_s1)}};
    end
  endgenerate

  // A beat at fill 0 opens a column, so whatever the accumulator holds from a
  // padded plane end or a dropped frame is discarded there.
  assign gbx_low  = ({{PAD_W{1'b0}}, gbx_data_s1} << gbx_fill_s1) & gbx_lane_mask;
  assign gbx_word = ((gbx_fill_s1 == {FILL_W{1'b0}}) ? {BGN_COL_BITS{1'b0}} : gbx_acc_q) | gbx_low;
  assign gbx_high = gbx_data_s1 >> gbx_rem_s1;

  always @(posedge clk) begin
    if (gbx_valid_s1) begin
      gbx_acc_q <= gbx_end_s1 ? {{PAD_W{1'b0}}, gbx_high} : gbx_word;
    end
    if (gbx_valid_s1 && gbx_end_s1) begin
      gbx_word_s2  <= gbx_word;
      gbx_col_s2   <= gbx_col_s1;
      gbx_first_s2 <= gbx_first_s1;
      gbx_last_s2  <= gbx_last_s1;
      gbx_page_s2  <= gbx_page_s1;
      gbx_code_s2  <= gbx_code_s1;
      gbx_syn_s2   <= gbx_syn_s1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gbx_valid_s2 <= 1'b0;
    end else begin
      gbx_valid_s2 <= gbx_valid_s1 && gbx_end_s1;
    end
  end

  // COLUMN STREAM
  // Only the hard plane goes to the stream syndrome. Soft planes are written to their pages alone.
  assign cmd_col_valid = gbx_valid_s2 && gbx_syn_s2;
  assign cmd_col_first = gbx_first_s2;
  assign cmd_col_last  = gbx_last_s2;
  assign cmd_col_idx   = gbx_col_s2;
  assign cmd_col_page  = gbx_page_s2;
  assign cmd_col_code  = gbx_code_s2;
  assign cmd_col_data  = gbx_word_s2;

  assign gbx_wr_en     = gbx_valid_s2;
  assign gbx_wr_page   = gbx_page_s2;
  assign gbx_wr_col    = gbx_col_s2;
  assign gbx_wr_data   = gbx_word_s2;

endmodule
