// Saturating statistics counters, cleared by a register write.
`include "bgn_size.vh"

module bgn_reg_stats (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             cmd_cpl_fire,
    input  wire [      `BGN_SIZE_CPL_W-1:0] cmd_cpl_data,
    input  wire                             cmd_dup_tag,
    input  wire [`BGN_SIZE_ABORT_IGN_W-1:0] cmd_ignored_aborts,
    input  wire                             pwr_soft_en_s1,      // soft enable, already one stage late
    input  wire                             stat_clear,
    input  wire [                      4:0] stat_clear_idx,
    input  wire [                      4:0] stat_rd_idx,
    output wire [ `BGN_SIZE_APB_DATA_W-1:0] stat_rd_value
);

  `include "bgn_defs.vh"

  localparam integer CNT_W = 32;
  localparam integer INC_W = BGN_FLIP_W;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam [4:0] STATS = BGN_STATS[4:0];

  // EVENT STAGE
  reg                        stat_cpl_s1;
  reg [BGN_CPL_STATUS_W-1:0] stat_status_s1;
  reg [  BGN_CPL_PATH_W-1:0] stat_path_s1;
  reg [      BGN_ITER_W-1:0] stat_iter_s1;
  reg [      BGN_FLIP_W-1:0] stat_flip01_s1;
  reg [      BGN_FLIP_W-1:0] stat_flip10_s1;
  reg                        stat_dup_s1;
  reg [ BGN_ABORT_IGN_W-1:0] stat_abort_s1;
  reg                        stat_clear_s1;
  reg [                 4:0] stat_clear_idx_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_cpl_s1    <= 1'b0;
      stat_status_s1 <= {BGN_CPL_STATUS_W{1'b0}};
      stat_path_s1   <= {BGN_CPL_PATH_W{1'b0}};
      stat_iter_s1   <= {BGN_ITER_W{1'b0}};
      stat_flip01_s1 <= {BGN_FLIP_W{1'b0}};
      stat_flip10_s1 <= {BGN_FLIP_W{1'b0}};
      stat_dup_s1    <= 1'b0;
      stat_abort_s1  <= {BGN_ABORT_IGN_W{1'b0}};
      stat_clear_s1  <= 1'b0;
      stat_clear_idx_s1 <= 5'd0;
    end else begin
      stat_cpl_s1    <= cmd_cpl_fire;
      stat_status_s1 <= cmd_cpl_data[BGN_CPL_STATUS_LSB+:BGN_CPL_STATUS_W];
      stat_path_s1   <= cmd_cpl_data[BGN_CPL_PATH_LSB+:BGN_CPL_PATH_W];
      stat_iter_s1   <= cmd_cpl_data[BGN_CPL_ITER_LSB+:BGN_ITER_W];
      stat_flip01_s1 <= cmd_cpl_data[BGN_CPL_F01_LSB+:BGN_FLIP_W];
      stat_flip10_s1 <= cmd_cpl_data[BGN_CPL_F10_LSB+:BGN_FLIP_W];
      stat_dup_s1    <= cmd_dup_tag;
      stat_abort_s1  <= cmd_ignored_aborts;
      stat_clear_s1  <= stat_clear;
      stat_clear_idx_s1 <= stat_clear_idx;
    end
  end

  // INCREMENT PER COUNTER
  reg [INC_W-1:0] stat_inc[0:BGN_STATS-1];
  integer i;
  always @(*) begin
    for (i = 0; i < BGN_STATS; i = i + 1) begin
      stat_inc[i] = {INC_W{1'b0}};
    end
    for (i = 0; i < BGN_STATUSES; i = i + 1) begin
      if (stat_cpl_s1 && (stat_status_s1 == i[BGN_CPL_STATUS_W-1:0])) begin
        stat_inc[BGN_STAT_CPL_BASE+i] = {{(INC_W - 1) {1'b0}}, 1'b1};
      end
    end
    if (stat_cpl_s1 && (stat_path_s1 == BGN_PATH_FAST)) begin
      stat_inc[BGN_STAT_FAST_ITER] = {{(INC_W - BGN_ITER_W) {1'b0}}, stat_iter_s1};
    end
    if (stat_cpl_s1 && (stat_path_s1 == BGN_PATH_SOFT)) begin
      stat_inc[BGN_STAT_SOFT_ITER] = {{(INC_W - BGN_ITER_W) {1'b0}}, stat_iter_s1};
    end
    stat_inc[BGN_STAT_SOFT_CYCLES] = {{(INC_W - 1) {1'b0}}, pwr_soft_en_s1};
    if (stat_cpl_s1) begin
      stat_inc[BGN_STAT_FLIP01] = stat_flip01_s1;
      stat_inc[BGN_STAT_FLIP10] = stat_flip10_s1;
    end
    stat_inc[BGN_STAT_DUP_TAG]   = {{(INC_W - 1) {1'b0}}, stat_dup_s1};
    stat_inc[BGN_STAT_ABORT_IGN] = {{(INC_W - BGN_ABORT_IGN_W) {1'b0}}, stat_abort_s1};
  end

  // COUNTERS
  reg [CNT_W-1:0] stat_count_q[0:BGN_STATS-1];
  reg [CNT_W-1:0] stat_next[0:BGN_STATS-1];
  reg [CNT_W:0] stat_sum;
  integer k;

  // The clear passes the event stage too, so it meets the events of its own cycle
  // and wins over them
  always @(*) begin
    for (k = 0; k < BGN_STATS; k = k + 1) begin
      stat_sum = {1'b0, stat_count_q[k]} + {{(CNT_W + 1 - INC_W) {1'b0}}, stat_inc[k]};
      if (stat_clear_s1 && (stat_clear_idx_s1 == k[4:0])) begin
        stat_next[k] = {CNT_W{1'b0}};
      end else begin
        stat_next[k] = stat_sum[CNT_W] ? CNT_MAX : stat_sum[CNT_W-1:0];
      end
    end
  end

  integer m;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (m = 0; m < BGN_STATS; m = m + 1) begin
        stat_count_q[m] <= {CNT_W{1'b0}};
      end
    end else begin
      for (m = 0; m < BGN_STATS; m = m + 1) begin
        stat_count_q[m] <= stat_next[m];
      end
    end
  end

  // A clear reaches its counter one stage after the write completes, so a read in that
  // stage returns zero for the counter being cleared
  wire stat_rd_cleared = stat_clear_s1 && (stat_clear_idx_s1 == stat_rd_idx);

  assign stat_rd_value = ((stat_rd_idx < STATS) && !stat_rd_cleared) ? stat_count_q[stat_rd_idx] :
      {CNT_W{1'b0}};

  wire stat_unused = ^{cmd_cpl_data[63:56], cmd_cpl_data[23:21], cmd_cpl_data[15:14], cmd_cpl_data[7:0]};

endmodule
