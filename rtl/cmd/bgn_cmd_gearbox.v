// Input gearbox from 128-bit beats to column words, and the read-page RAM.
module bgn_cmd_gearbox (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          gbx_beat_valid,
    input  wire [ 127:0] gbx_beat_data,
    input  wire [  10:0] gbx_beat_fill,
    input  wire [   7:0] gbx_beat_rem,
    input  wire          gbx_beat_end,
    input  wire [   5:0] gbx_beat_col,
    input  wire          gbx_beat_first,
    input  wire          gbx_beat_last,
    input  wire [   2:0] gbx_beat_page,
    input  wire [   2:0] gbx_beat_code,
    input  wire [   7:0] gbx_beat_z,
    output wire          cmd_col_valid,
    output wire          cmd_col_first,
    output wire          cmd_col_last,
    output wire [   5:0] cmd_col_idx,
    output wire [   2:0] cmd_col_page,
    output wire [   2:0] cmd_col_code,
    output wire [1151:0] cmd_col_data,
    input  wire          hdd_pg_rd_en,
    input  wire [   8:0] hdd_pg_rd_addr,
    output wire [1151:0] cmd_pg_rd_data
);

  `include "bgn_defs.vh"

  localparam integer PAD_W = BGN_COL_BITS - BGN_CMD_W;

  // BEAT STAGE
  reg                        gbx_valid_s1;
  reg  [      BGN_CMD_W-1:0] gbx_data_s1;
  reg  [               10:0] gbx_fill_s1;
  reg  [                7:0] gbx_rem_s1;
  reg                        gbx_end_s1;
  reg  [      BGN_COL_W-1:0] gbx_col_s1;
  reg                        gbx_first_s1;
  reg                        gbx_last_s1;
  reg  [     BGN_PAGE_W-1:0] gbx_page_s1;
  reg  [ BGN_CODE_IDX_W-1:0] gbx_code_s1;
  reg  [        BGN_Z_W-1:0] gbx_z_s1;

  // COLUMN STAGE
  reg  [   BGN_COL_BITS-1:0] gbx_acc_q;  // column being filled
  reg                        gbx_valid_s2;
  reg  [   BGN_COL_BITS-1:0] gbx_word_s2;
  reg  [      BGN_COL_W-1:0] gbx_col_s2;
  reg                        gbx_first_s2;
  reg                        gbx_last_s2;
  reg  [     BGN_PAGE_W-1:0] gbx_page_s2;
  reg  [ BGN_CODE_IDX_W-1:0] gbx_code_s2;
  reg  [BGN_PAGE_ADDR_W-1:0] gbx_row_s2;

  wire [   BGN_COL_BITS-1:0] gbx_lane_mask;
  wire [   BGN_COL_BITS-1:0] gbx_low;
  wire [   BGN_COL_BITS-1:0] gbx_word;
  wire [      BGN_CMD_W-1:0] gbx_high;
  wire [BGN_PAGE_ADDR_W-1:0] gbx_row;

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
  assign gbx_word = ((gbx_fill_s1 == 11'd0) ? {BGN_COL_BITS{1'b0}} : gbx_acc_q) | gbx_low;
  assign gbx_high = gbx_data_s1 >> gbx_rem_s1;
  assign gbx_row  = {1'b0, gbx_page_s1, 5'd0} + {4'd0, gbx_page_s1, 2'd0} + {3'd0, gbx_col_s1};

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
      gbx_row_s2   <= gbx_row;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gbx_valid_s2 <= 1'b0;
    end else begin
      gbx_valid_s2 <= gbx_valid_s1 && gbx_end_s1;
    end
  end

  // PAGE RAM
  bgn_ram_1r1w #(
      .WIDTH (BGN_COL_BITS),
      .DEPTH (BGN_PAGE_ROWS),
      .ADDR_W(BGN_PAGE_ADDR_W)
  ) u_page_ram (
      .clk        (clk),
      .ram_wr_en  (gbx_valid_s2),
      .ram_wr_addr(gbx_row_s2),
      .ram_wr_data(gbx_word_s2),
      .ram_rd_en  (hdd_pg_rd_en),
      .ram_rd_addr(hdd_pg_rd_addr),
      .ram_rd_data(cmd_pg_rd_data)
  );

  // COLUMN STREAM
  assign cmd_col_valid = gbx_valid_s2;
  assign cmd_col_first = gbx_first_s2;
  assign cmd_col_last  = gbx_last_s2;
  assign cmd_col_idx   = gbx_col_s2;
  assign cmd_col_page  = gbx_page_s2;
  assign cmd_col_code  = gbx_code_s2;
  assign cmd_col_data  = gbx_word_s2;

endmodule
