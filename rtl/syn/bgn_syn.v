// Stream syndrome, zero count and erased test of hard planes, and the output CRC check.
`include "bgn_size.vh"

module bgn_syn (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            cmd_col_valid,
    input  wire                            cmd_col_first,
    input  wire                            cmd_col_last,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `BGN_SIZE_COL_W-1:0] cmd_col_idx,       // read by the bound checker
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [    `BGN_SIZE_PAGE_W-1:0] cmd_col_page,
    input  wire [`BGN_SIZE_CODE_IDX_W-1:0] cmd_col_code,
    input  wire [  `BGN_SIZE_COL_BITS-1:0] cmd_col_data,
    input  wire [ `BGN_SIZE_Z_TABLE_W-1:0] reg_code_z,
    input  wire [  `BGN_SIZE_ZCOUNT_W-1:0] reg_erased_thr,
    input  wire [ `BGN_SIZE_COLDESC_W-1:0] reg_syn_col_desc,
    output reg                             syn_page_valid,
    output reg  [    `BGN_SIZE_PAGE_W-1:0] syn_page_idx,
    output reg                             syn_page_zero,
    output reg                             syn_page_erased,
    input  wire                            syn_crc_in_valid,
    input  wire [`BGN_SIZE_AXI_DATA_W-1:0] syn_crc_in_data,
    input  wire [   `BGN_SIZE_BYTES_W-1:0] syn_crc_in_bytes,
    input  wire                            syn_crc_in_first,
    input  wire                            syn_crc_in_last,
    output reg                             syn_crc_done,
    output reg                             syn_crc_ok
);

  `undef BGN_DEFS_VH
  `include "bgn_defs.vh"

  localparam integer COL_W = BGN_COL_BITS;
  localparam integer COUNT_W = 11;
  localparam integer GROUP = 48;
  localparam integer GROUPS = COL_W / GROUP;
  localparam integer GROUP_COUNT_W = 6;
  localparam integer CRC_W = 32;

  // Running the CRC over the stored CRC bytes as well leaves this fixed
  // register value exactly when they match, so the last four bytes need no
  // alignment to a beat.
  localparam [CRC_W-1:0] CRC_RESIDUE = 32'hB798B438;
  localparam [CRC_W-1:0] CRC_INIT = 32'hFFFFFFFF;

  // COLUMN INPUT (S1)
  // The descriptor arrives one cycle after its column, from the lookup that
  // bgn_top addresses with the command unit's column code and index
  reg                     valid_s1;
  reg                     first_s1;
  reg                     last_s1;
  reg  [  BGN_PAGE_W-1:0] page_s1;
  reg  [     BGN_Z_W-1:0] z_s1;
  reg  [BGN_ZCOUNT_W-1:0] thr_s1;
  reg  [BGN_ZCOUNT_W-1:0] page_thr_q;
  reg  [       COL_W-1:0] data_s1;

  wire [BGN_ZCOUNT_W-1:0] col_thr = cmd_col_first ? reg_erased_thr : page_thr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= cmd_col_valid;
    end
  end

  always @(posedge clk) begin
    if (cmd_col_valid) begin
      first_s1   <= cmd_col_first;
      last_s1    <= cmd_col_last;
      page_s1    <= cmd_col_page;
      z_s1       <= reg_code_z[cmd_col_code*BGN_Z_W+:BGN_Z_W];
      thr_s1     <= col_thr;
      page_thr_q <= col_thr;
      data_s1    <= cmd_col_data;
    end
  end

  // SYNDROME
  wire [COL_W-1:0] acc_syn0;
  wire [COL_W-1:0] acc_syn1;

  bgn_col_acc #(
      .LANES(BGN_Z_MAX)
  ) u_acc (
      .clk      (clk),
      .rst_n    (rst_n),
      .acc_clear(valid_s1 && first_s1),
      .acc_valid(valid_s1),
      .acc_col  (data_s1),
      .acc_desc (reg_syn_col_desc),
      .acc_z    (z_s1),
      .acc_syn0 (acc_syn0),
      .acc_syn1 (acc_syn1)
  );

  // ONES COUNT
  // Lanes at Z and above are zero, so a column holds 6Z minus its ones
  // zero bits.
  reg [GROUP_COUNT_W-1:0] group_ones_s1[0:GROUPS-1];
  reg [GROUP_COUNT_W-1:0] group_ones_s2[0:GROUPS-1];
  reg [      COUNT_W-1:0] col_ones_s2;

  always @(*) begin : group_count
    integer group;
    integer bit_index;
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_ones_s1[group] = {GROUP_COUNT_W{1'b0}};
      for (bit_index = 0; bit_index < GROUP; bit_index = bit_index + 1) begin
        group_ones_s1[group] = group_ones_s1[group] +
            {{(GROUP_COUNT_W - 1) {1'b0}}, data_s1[group*GROUP+bit_index]};
      end
    end
  end

  always @(*) begin : column_count
    integer group;
    col_ones_s2 = {COUNT_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      col_ones_s2 = col_ones_s2 + {{(COUNT_W - GROUP_COUNT_W) {1'b0}}, group_ones_s2[group]};
    end
  end

  // PAGE PIPELINE (S2 TO S4)
  reg                    valid_s2;
  reg                    first_s2;
  reg                    last_s2;
  reg [  BGN_PAGE_W-1:0] page_s2;
  reg [BGN_ZCOUNT_W-1:0] col_bits_s2;
  reg [BGN_ZCOUNT_W-1:0] thr_s2;
  reg                    valid_s3;
  reg                    first_s3;
  reg                    last_s3;
  reg [  BGN_PAGE_W-1:0] page_s3;
  reg [BGN_ZCOUNT_W-1:0] thr_s3;
  reg [BGN_ZCOUNT_W-1:0] col_zeros_s3;
  reg                    valid_s4;
  reg                    last_s4;
  reg [  BGN_PAGE_W-1:0] page_s4;
  reg [BGN_ZCOUNT_W-1:0] thr_s4;
  reg [BGN_ZCOUNT_W-1:0] zeros_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  always @(posedge clk) begin : page_stages
    integer group;
    if (valid_s1) begin
      first_s2    <= first_s1;
      last_s2     <= last_s1;
      page_s2     <= page_s1;
      thr_s2      <= thr_s1;
      col_bits_s2 <= {{(BGN_ZCOUNT_W - BGN_Z_W) {1'b0}}, z_s1} * BGN_GF_BITS[BGN_ZCOUNT_W-1:0];
      for (group = 0; group < GROUPS; group = group + 1) begin
        group_ones_s2[group] <= group_ones_s1[group];
      end
    end
    if (valid_s2) begin
      first_s3     <= first_s2;
      last_s3      <= last_s2;
      page_s3      <= page_s2;
      thr_s3       <= thr_s2;
      col_zeros_s3 <= col_bits_s2 - {{(BGN_ZCOUNT_W - COUNT_W) {1'b0}}, col_ones_s2};
    end
    if (valid_s3) begin
      last_s4  <= last_s3;
      page_s4  <= page_s3;
      thr_s4   <= thr_s3;
      zeros_s4 <= (first_s3 ? {BGN_ZCOUNT_W{1'b0}} : zeros_s4) + col_zeros_s3;
    end
  end

  // PAGE ANSWER
  // The page's zero count is complete in the same cycle as its syndrome
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_page_valid <= 1'b0;
    end else begin
      syn_page_valid <= valid_s4 && last_s4;
    end
  end

  always @(posedge clk) begin
    if (valid_s4 && last_s4) begin
      syn_page_idx    <= page_s4;
      syn_page_zero   <= ~|{acc_syn0, acc_syn1};
      syn_page_erased <= (zeros_s4 <= thr_s4);
    end
  end

  // CRC INPUT
  reg                       valid_c1;
  reg                       first_c1;
  reg                       last_c1;
  reg  [   BGN_BYTES_W-1:0] bytes_c1;
  reg  [BGN_AXI_DATA_W-1:0] data_c1;
  reg  [         CRC_W-1:0] crc_q;
  wire [         CRC_W-1:0] crc_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c1 <= 1'b0;
    end else begin
      valid_c1 <= syn_crc_in_valid;
    end
  end

  always @(posedge clk) begin
    if (syn_crc_in_valid) begin
      first_c1 <= syn_crc_in_first;
      last_c1  <= syn_crc_in_last;
      bytes_c1 <= syn_crc_in_bytes;
      data_c1  <= syn_crc_in_data;
    end
  end

  // CRC UPDATE
  bgn_crc32c_256 u_crc (
      .crc_in   (first_c1 ? CRC_INIT : crc_q),
      .crc_data (data_c1),
      .crc_bytes(bytes_c1),
      .crc_out  (crc_next)
  );

  always @(posedge clk) begin
    if (valid_c1) begin
      crc_q <= crc_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_crc_done <= 1'b0;
    end else begin
      syn_crc_done <= valid_c1 && last_c1;
    end
  end

  always @(posedge clk) begin
    if (valid_c1 && last_c1) begin
      syn_crc_ok <= (crc_next == CRC_RESIDUE);
    end
  end

endmodule
