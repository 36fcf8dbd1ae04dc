// Fast output slots with their claim flags and the column reads of the CRC and DRAM stages.
`include "bgn_size.vh"

module bgn_dma_fast (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            fast_alive,
    // column writes from the decoder
    input  wire                            hdd_slot_wr_en,
    input  wire                            hdd_slot_wr_slot,
    input  wire [     `BGN_SIZE_COL_W-1:0] hdd_slot_wr_col,
    input  wire [  `BGN_SIZE_COL_BITS-1:0] hdd_slot_wr_data,
    input  wire [`BGN_SIZE_FAST_SLOTS-1:0] hdd_slot_claim,    // one-hot pulse
    output wire [`BGN_SIZE_FAST_SLOTS-1:0] dma_slot_free,
    // slot ownership
    input  wire [`BGN_SIZE_FAST_SLOTS-1:0] fast_release,
    output wire [`BGN_SIZE_FAST_SLOTS-1:0] fast_busy,         // claimed, not yet released
    // CRC stage reads
    input  wire                            fast_crc_rd_en,
    input  wire                            fast_crc_rd_slot,
    input  wire [     `BGN_SIZE_COL_W-1:0] fast_crc_rd_col,
    output wire                            fast_crc_rd_wait,  // column read in flight
    output wire [  `BGN_SIZE_COL_BITS-1:0] fast_crc_rd_data,
    // DRAM stage reads
    input  wire                            fast_wr_rd_en,
    input  wire                            fast_wr_rd_slot,
    input  wire [     `BGN_SIZE_COL_W-1:0] fast_wr_rd_col,
    output wire                            fast_wr_rd_wait,   // column read in flight
    output wire [  `BGN_SIZE_COL_BITS-1:0] fast_wr_rd_data
);

  `include "bgn_defs.vh"

  localparam integer SLOTS = BGN_FAST_SLOTS;
  localparam integer COL_W = BGN_COL_BITS;

  // A slot is written only between its claim and its result, and read only after its result,
  // so one port per slot is enough.
  reg  [SLOTS-1:0] slot_busy_q;
  wire [COL_W-1:0] slot_rdata   [0:SLOTS-1];

  // SLOT REQUEST STAGE
  // Slot requests are registered, so that the macros of a slot take their address and enables
  // straight from flops. A read returns its column two cycles after the request.
  reg  [COL_W-1:0] slot_wdata_q;
  reg              crc_wait_q;
  reg              wr_wait_q;

  always @(posedge clk) begin
    slot_wdata_q <= hdd_slot_wr_data;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_wait_q <= 1'b0;
      wr_wait_q  <= 1'b0;
    end else begin
      crc_wait_q <= fast_crc_rd_en;
      wr_wait_q  <= fast_wr_rd_en;
    end
  end

  // SLOTS
  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      wire slot_wr = hdd_slot_wr_en && (hdd_slot_wr_slot == s);
      wire slot_crc_rd = fast_crc_rd_en && (fast_crc_rd_slot == s);
      wire slot_wr_rd = fast_wr_rd_en && (fast_wr_rd_slot == s);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_busy_q[s] <= 1'b0;
        end else if (hdd_slot_claim[s]) begin
          slot_busy_q[s] <= 1'b1;
        end else if (fast_release[s]) begin
          slot_busy_q[s] <= 1'b0;
        end
      end

      reg                 slot_ce_q;
      reg                 slot_we_q;
      reg [BGN_COL_W-1:0] slot_addr_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_ce_q <= 1'b0;
          slot_we_q <= 1'b0;
        end else begin
          slot_ce_q <= slot_wr || slot_crc_rd || slot_wr_rd;
          slot_we_q <= slot_wr;
        end
      end

      always @(posedge clk) begin
        slot_addr_q <= slot_wr ? hdd_slot_wr_col : (slot_crc_rd ? fast_crc_rd_col : fast_wr_rd_col);
      end

      bgn_ram_1p #(
          .WIDTH (COL_W),
          .DEPTH (BGN_NB_MAX),
          .ADDR_W(BGN_COL_W)
      ) u_slot_ram (
          .clk      (clk),
          .ram_ce   (slot_ce_q),
          .ram_we   (slot_we_q),
          .ram_addr (slot_addr_q),
          .ram_wdata(slot_wdata_q),
          .ram_rdata(slot_rdata[s])
      );
    end
  endgenerate

  // OUTPUTS
  assign fast_busy        = slot_busy_q;
  assign dma_slot_free    = ~slot_busy_q & {SLOTS{fast_alive}};
  assign fast_crc_rd_wait = crc_wait_q;
  assign fast_crc_rd_data = slot_rdata[fast_crc_rd_slot];
  assign fast_wr_rd_wait  = wr_wait_q;
  assign fast_wr_rd_data  = slot_rdata[fast_wr_rd_slot];

endmodule
