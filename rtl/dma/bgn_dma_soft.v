// Soft output slots, their column reader and the flip counts against the hard plane.
`include "bgn_size.vh"

module bgn_dma_soft (
    input wire clk,
    input wire rst_n,
    input wire sft_alive,
    // decision writes from the scheduler
    input wire [`BGN_SIZE_LANES-1:0] sch_slot_wr_en,
    input wire sch_slot_wr_slot,
    input wire [`BGN_SIZE_ROW_ADDR-1:0] sch_slot_wr_addr,
    input wire [`BGN_SIZE_ROW_BITS-1:0] sch_slot_wr_data,
    input wire [`BGN_SIZE_SOFT_SLOTS-1:0] sch_soft_slot_claim,  // one-hot pulse
    output wire [`BGN_SIZE_SOFT_SLOTS-1:0] dma_soft_slot_free,
    // slot ownership
    input wire [`BGN_SIZE_SOFT_SLOTS-1:0] sft_own,  // a result holding the slot was taken
    input wire [`BGN_SIZE_SOFT_SLOTS-1:0] sft_release,
    output wire [`BGN_SIZE_SOFT_SLOTS-1:0] sft_busy,  // claimed, not yet released
    output wire [`BGN_SIZE_SOFT_SLOTS-1:0] sft_owned,  // its result is in the output path
    // column reader, configured for the whole job
    input wire sft_cfg_slot,
    input wire sft_cfg_from_page,
    input wire [`BGN_SIZE_PAGE_W-1:0] sft_cfg_page,
    input wire [`BGN_SIZE_Z_W-1:0] sft_cfg_z,
    input wire sft_cfg_flips,
    input wire sft_flip_clear,
    input wire sft_col_req,
    input wire [`BGN_SIZE_COL_W-1:0] sft_col_idx,
    output wire sft_col_valid,  // column word ready and held until the next request
    output wire [`BGN_SIZE_COL_BITS-1:0] sft_col_data,
    output wire sft_idle,
    output wire [`BGN_SIZE_FLIP_W-1:0] sft_flips01,
    output wire [`BGN_SIZE_FLIP_W-1:0] sft_flips10,
    // hard-plane reads
    output wire dma_pg_rd_en,
    output wire [`BGN_SIZE_PAGE_W-1:0] dma_pg_rd_page,
    output wire [`BGN_SIZE_COL_W-1:0] dma_pg_rd_col,
    input wire [`BGN_SIZE_COL_BITS-1:0] cmd_dma_pg_rd_data
);

  `include "bgn_defs.vh"

  localparam integer SLOTS = BGN_SOFT_SLOTS;
  localparam integer BANKS = BGN_LANES;
  localparam integer ROW_W = BGN_BANK_ADDR_W;
  localparam integer ROW_BITS = BANKS * BGN_GF_BITS;  // 96
  localparam integer COL_W = BGN_COL_BITS;
  localparam integer GROUP_W = BGN_GROUP_W;
  localparam integer COUNT_W = $clog2(COL_W + 1);
  localparam [ROW_W-1:0] COL_ROWS = BGN_GROUP_ROWS[ROW_W-1:0];

  // SLOT OWNERSHIP
  reg [SLOTS-1:0] sft_busy_q;
  reg [SLOTS-1:0] sft_owned_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sft_busy_q  <= {SLOTS{1'b0}};
      sft_owned_q <= {SLOTS{1'b0}};
    end else begin
      sft_busy_q  <= (sft_busy_q | sch_soft_slot_claim) & ~sft_release;
      sft_owned_q <= (sft_owned_q | sft_own) & ~sft_release;
    end
  end

  // COLUMN READER
  reg rdr_busy_q;  // group reads in progress
  reg rdr_wait_q;  // last read in flight
  reg [BGN_COL_W-1:0] rdr_col_q;
  reg [GROUP_W-1:0] rdr_group_q;
  reg rdr_data_valid_q;  // slot row data arrives this cycle
  reg [GROUP_W-1:0] rdr_data_group_q;
  reg [COL_W-1:0] rdr_word_q;
  reg rdr_flip_due_q;  // word and hard plane both ready for counting

  wire [GROUP_W:0] rdr_groups = ({1'b0, sft_cfg_z[7:4]}) + {{GROUP_W{1'b0}}, (sft_cfg_z[3:0] != 4'd0)};
  wire rdr_last_group = ({1'b0, rdr_group_q} == rdr_groups - 1'b1);
  wire rdr_slot_rd = rdr_busy_q && !sft_cfg_from_page;
  wire rdr_page_rd = (rdr_busy_q && sft_cfg_from_page) || (rdr_slot_rd && rdr_last_group && sft_cfg_flips);
  wire [ROW_W-1:0] rdr_row = {{(ROW_W - BGN_COL_W) {1'b0}}, rdr_col_q} * COL_ROWS +
      {{(ROW_W - GROUP_W) {1'b0}}, rdr_group_q};
  wire rdr_done = rdr_busy_q && (sft_cfg_from_page || rdr_last_group);

  wire [ROW_BITS-1:0] slot_row_data[0:SLOTS-1];
  reg rdr_slot_q;  // slot of the row in flight

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdr_busy_q       <= 1'b0;
      rdr_wait_q       <= 1'b0;
      rdr_col_q        <= {BGN_COL_W{1'b0}};
      rdr_group_q      <= {GROUP_W{1'b0}};
      rdr_data_valid_q <= 1'b0;
      rdr_data_group_q <= {GROUP_W{1'b0}};
      rdr_slot_q       <= 1'b0;
      rdr_flip_due_q   <= 1'b0;
    end else begin
      if (sft_col_req) begin
        rdr_busy_q  <= 1'b1;
        rdr_col_q   <= sft_col_idx;
        rdr_group_q <= {GROUP_W{1'b0}};
      end else if (rdr_done) begin
        rdr_busy_q <= 1'b0;
      end else if (rdr_busy_q) begin
        rdr_group_q <= rdr_group_q + 1'b1;
      end
      rdr_wait_q       <= rdr_done;
      rdr_data_valid_q <= rdr_slot_rd;
      rdr_data_group_q <= rdr_group_q;
      rdr_slot_q       <= sft_cfg_slot;
      rdr_flip_due_q   <= rdr_wait_q && sft_cfg_flips && !sft_cfg_from_page;
    end
  end

  // Row g of a column holds symbols 16 g to 16 g + 15, one per bank
  always @(posedge clk) begin
    if (rdr_data_valid_q) begin
      rdr_word_q[rdr_data_group_q*ROW_BITS+:ROW_BITS] <= slot_row_data[rdr_slot_q];
    end else if (rdr_wait_q && sft_cfg_from_page) begin
      rdr_word_q <= cmd_dma_pg_rd_data;
    end
  end

  assign sft_col_valid  = !rdr_busy_q && !rdr_wait_q;
  assign sft_col_data   = rdr_word_q;
  assign dma_pg_rd_en   = rdr_page_rd;
  assign dma_pg_rd_page = sft_cfg_page;
  assign dma_pg_rd_col  = rdr_col_q;

  // SLOT RAMS
  genvar slot;
  genvar bank;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        bgn_ram_1r1w #(
            .WIDTH (BGN_GF_BITS),
            .DEPTH (BGN_BANK_DEPTH),
            .ADDR_W(ROW_W),
            .COLLISION_BUFFER(1'b0)
        ) u_bank_ram (
            .clk        (clk),
            .ram_wr_en  (sch_slot_wr_en[bank] && (sch_slot_wr_slot == slot)),
            .ram_wr_addr(sch_slot_wr_addr[bank*ROW_W+:ROW_W]),
            .ram_wr_data(sch_slot_wr_data[bank*BGN_GF_BITS+:BGN_GF_BITS]),
            .ram_rd_en  (rdr_slot_rd && (sft_cfg_slot == slot)),
            .ram_rd_addr(rdr_row),
            .ram_rd_data(slot_row_data[slot][bank*BGN_GF_BITS+:BGN_GF_BITS])
        );
      end
    end
  endgenerate

  // FLIP COUNTS
  // Lanes at or above Z hold no symbol in either word, so they are masked out.
  reg [COL_W-1:0] flip_mask;
  integer bit_index;
  always @(*) begin
    for (bit_index = 0; bit_index < COL_W; bit_index = bit_index + 1) begin
      flip_mask[bit_index] = ((bit_index / BGN_GF_BITS) < sft_cfg_z);
    end
  end

  wire [   COUNT_W-1:0] count01_s2;
  wire [   COUNT_W-1:0] count10_s2;
  reg                   flip_s1_q;
  reg                   flip_s2_q;
  reg  [BGN_FLIP_W-1:0] flips01_q;
  reg  [BGN_FLIP_W-1:0] flips10_q;

  bgn_hdd_popcount #(
      .WIDTH  (COL_W),
      .GROUP  (48),
      .COUNT_W(COUNT_W)
  ) u_count01 (
      .clk         (clk),
      .rst_n       (rst_n),
      .pop_en_s0   (rdr_flip_due_q),
      .pop_bits_s0 (rdr_word_q & ~cmd_dma_pg_rd_data & flip_mask),
      .pop_count_s2(count01_s2)
  );

  bgn_hdd_popcount #(
      .WIDTH  (COL_W),
      .GROUP  (48),
      .COUNT_W(COUNT_W)
  ) u_count10 (
      .clk         (clk),
      .rst_n       (rst_n),
      .pop_en_s0   (rdr_flip_due_q),
      .pop_bits_s0 (~rdr_word_q & cmd_dma_pg_rd_data & flip_mask),
      .pop_count_s2(count10_s2)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_s1_q <= 1'b0;
      flip_s2_q <= 1'b0;
      flips01_q <= {BGN_FLIP_W{1'b0}};
      flips10_q <= {BGN_FLIP_W{1'b0}};
    end else begin
      flip_s1_q <= rdr_flip_due_q;
      flip_s2_q <= flip_s1_q;
      if (sft_flip_clear) begin
        flips01_q <= {BGN_FLIP_W{1'b0}};
        flips10_q <= {BGN_FLIP_W{1'b0}};
      end else if (flip_s2_q) begin
        flips01_q <= flips01_q + {{(BGN_FLIP_W - COUNT_W) {1'b0}}, count01_s2};
        flips10_q <= flips10_q + {{(BGN_FLIP_W - COUNT_W) {1'b0}}, count10_s2};
      end
    end
  end

  assign sft_flips01 = flips01_q;
  assign sft_flips10 = flips10_q;
  assign sft_idle = !rdr_busy_q && !rdr_wait_q && !rdr_flip_due_q && !flip_s1_q && !flip_s2_q;

  assign sft_busy = sft_busy_q;
  assign sft_owned = sft_owned_q;
  assign dma_soft_slot_free = ~sft_busy_q & {SLOTS{sft_alive}};

endmodule
