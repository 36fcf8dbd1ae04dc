// Per-die LLR tables, written over APB and read by the demapper.
`include "bgn_size.vh"

module bgn_reg_llr (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             llr_wr_en,
    input  wire [      `BGN_SIZE_DIE_W-1:0] llr_wr_die,
    input  wire [                      3:0] llr_wr_entry,
    input  wire [      `BGN_SIZE_LLR_W-1:0] llr_wr_value,
    input  wire [      `BGN_SIZE_DIE_W-1:0] llr_rd_die,
    input  wire [                      3:0] llr_rd_entry,
    output wire [      `BGN_SIZE_LLR_W-1:0] llr_rd_value,
    input  wire [      `BGN_SIZE_DIE_W-1:0] llr_die,
    output wire [`BGN_SIZE_LLR_TABLE_W-1:0] reg_llr_table
);

  `include "bgn_defs.vh"

  localparam integer TABLE_W = BGN_LLR_ENTRIES * BGN_LLR_W;
  localparam [BGN_LLR_W-1:0] LLR_PLUS = 6'sd12;
  localparam [BGN_LLR_W-1:0] LLR_MINUS = -6'sd12;
  localparam [BGN_LLR_W-1:0] LLR_MOST_NEGATIVE = 6'b100000;
  localparam [BGN_LLR_W-1:0] LLR_CLAMPED = 6'b100001;  // -31

  // Levels 0 to 3 and hard 0 read as a 0 bit, the rest as a 1 bit
  localparam [TABLE_W-1:0] TABLE_RESET = {
    LLR_MINUS,
    LLR_PLUS,
    LLR_MINUS,
    LLR_MINUS,
    LLR_MINUS,
    LLR_MINUS,
    LLR_PLUS,
    LLR_PLUS,
    LLR_PLUS,
    LLR_PLUS
  };

  reg [TABLE_W-1:0] llr_table_q[0:BGN_DIES-1];

  wire [BGN_LLR_W-1:0] llr_store = (llr_wr_value == LLR_MOST_NEGATIVE) ? LLR_CLAMPED : llr_wr_value;

  integer d;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (d = 0; d < BGN_DIES; d = d + 1) begin
        llr_table_q[d] <= TABLE_RESET;
      end
    end else if (llr_wr_en) begin
      llr_table_q[llr_wr_die][llr_wr_entry*BGN_LLR_W+:BGN_LLR_W] <= llr_store;
    end
  end

  wire [TABLE_W-1:0] llr_rd_table = llr_table_q[llr_rd_die];

  assign llr_rd_value = llr_rd_table[llr_rd_entry*BGN_LLR_W+:BGN_LLR_W];

  // DEMAPPER PORT
  // The table of llr_die leaves from a register, so the die select of the scheduler does
  // not cross the unit in one cycle. The scheduler takes the table one cycle after it
  // names the die.
  reg [TABLE_W-1:0] llr_out_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_out_q <= TABLE_RESET;
    end else begin
      llr_out_q <= llr_table_q[llr_die];
    end
  end

  assign reg_llr_table = llr_out_q;

endmodule
