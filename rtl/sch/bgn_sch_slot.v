// Decision writes to the claimed soft slot, held back until the stop test of the layer before.
module bgn_sch_slot (
    clk,
    rst_n,
    slot_flush,
    slot_z,
    slot_sel,
    slot_tests_done,
    slot_stop,
    slot_stop_layer,
    slot_push,
    slot_push_layer,
    slot_push_col,
    slot_push_base,
    slot_push_live,
    slot_push_dec,
    sch_slot_wr_en,
    sch_slot_wr_slot,
    sch_slot_wr_addr,
    sch_slot_wr_data,
    slot_wr_layer,
    slot_idle
);

  `include "bgn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire slot_flush;
  input wire [BGN_Z_W-1:0] slot_z;
  input wire slot_sel;
  input wire [5:0] slot_tests_done;
  input wire slot_stop;
  input wire [5:0] slot_stop_layer;
  input wire slot_push;
  input wire [5:0] slot_push_layer;
  input wire [BGN_COL_W-1:0] slot_push_col;
  input wire [7:0] slot_push_base;
  input wire [4:0] slot_push_live;
  input wire [BGN_ROW_BITS-1:0] slot_push_dec;
  output reg [BGN_LANES-1:0] sch_slot_wr_en;
  output reg sch_slot_wr_slot;
  output reg [BGN_LANES*BGN_BANK_ADDR_W-1:0] sch_slot_wr_addr;
  output reg [BGN_ROW_BITS-1:0] sch_slot_wr_data;
  output reg [5:0] slot_wr_layer;
  output wire slot_idle;

  localparam integer DEPTH = 64;
  localparam integer ADDR_W = 6;
  localparam integer LAYER_W = BGN_ITER_W + $clog2(BGN_LAYERS);  // layers of a decode
  localparam integer LIVE_W = $clog2(BGN_LANES + 1);  // live symbols of a window

  // Queue entry {decisions, live, base, column, layer}
  localparam integer COL_LSB = LAYER_W;
  localparam integer BASE_LSB = COL_LSB + BGN_COL_W;
  localparam integer LIVE_LSB = BASE_LSB + BGN_Z_W;
  localparam integer DEC_LSB = LIVE_LSB + LIVE_W;
  localparam integer ENTRY_W = DEC_LSB + BGN_ROW_BITS;
  localparam integer ROW_W = BGN_BANK_ADDR_W;

  // PENDING DECISIONS
  wire head_valid;
  wire [ENTRY_W-1:0] head;
  wire pop;
  wire drop;

  bgn_sch_queue_ram #(
      .WIDTH (ENTRY_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .queue_flush(slot_flush || drop),
      .queue_push(slot_push),
      .queue_push_data({
        slot_push_dec, slot_push_live, slot_push_base, slot_push_col, slot_push_layer
      }),
      .queue_pop(pop),
      .queue_valid(head_valid),
      .queue_head(head)
  );

  wire [LAYER_W-1:0] head_layer = head[LAYER_W-1:0];
  wire [BGN_COL_W-1:0] head_col = head[COL_LSB+:BGN_COL_W];
  wire [BGN_Z_W-1:0] head_base = head[BASE_LSB+:BGN_Z_W];
  wire [LIVE_W-1:0] head_live = head[LIVE_LSB+:LIVE_W];
  wire [BGN_ROW_BITS-1:0] head_dec = head[DEC_LSB+:BGN_ROW_BITS];

  // A layer's decisions go out once the test of the layer before it has
  // passed without a stop; a stop drops the rest of the queue, which is all
  // from later layers
  wire release_ok = (head_layer <= slot_tests_done);
  assign drop = head_valid && slot_stop && (head_layer > slot_stop_layer);

  // BANK MAPPING
  wire [ROW_W-1:0] col_row = {{(ROW_W - BGN_COL_W) {1'b0}}, head_col} * BGN_GROUP_ROWS[ROW_W-1:0];
  wire [8:0] span = {1'b0, slot_z} - {1'b0, head_base};
  reg [BGN_LANES-1:0] dir_live;
  reg [BGN_LANES-1:0] wrap_live;
  reg [ROW_W-1:0] dir_row[0:BGN_LANES-1];
  reg [BGN_GF_BITS-1:0] dir_dec[0:BGN_LANES-1];
  reg [BGN_GF_BITS-1:0] wrap_dec[0:BGN_LANES-1];
  reg [3:0] dir_lane;
  reg [8:0] dir_sym;
  reg [8:0] wrap_lane;
  integer bank;

  always @(*) begin
    for (bank = 0; bank < BGN_LANES; bank = bank + 1) begin
      dir_lane        = bank[3:0] - head_base[3:0];
      dir_sym         = {1'b0, head_base} + {5'd0, dir_lane};
      dir_live[bank]  = ({1'b0, dir_lane} < head_live) && (dir_sym < {1'b0, slot_z});
      dir_row[bank]   = col_row + {{(ROW_W - 4) {1'b0}}, dir_sym[7:4]};
      dir_dec[bank]   = head_dec[dir_lane*6+:6];
      wrap_lane       = bank[8:0] + span;
      wrap_live[bank] = (wrap_lane < {4'd0, head_live});
      wrap_dec[bank]  = head_dec[wrap_lane[3:0]*6+:6];
    end
  end

  wire [BGN_LANES-1:0] split = dir_live & wrap_live;

  // WRITE PASSES
  // A bank that takes a direct and a wrapped symbol of one window writes the
  // wrapped one (row 0) in a second pass
  reg second_q;
  wire go = head_valid && release_ok && !drop && !slot_flush;
  assign pop = go && (second_q || (split == 16'd0));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q <= 1'b0;
    end else if (slot_flush || drop) begin
      second_q <= 1'b0;
    end else if (go) begin
      second_q <= !second_q && (split != 16'd0);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_slot_wr_en <= 16'd0;
    end else if (!go) begin
      sch_slot_wr_en <= 16'd0;
    end else if (second_q) begin
      sch_slot_wr_en <= split;
    end else begin
      sch_slot_wr_en <= dir_live | wrap_live;
    end
  end

  integer wr_bank;

  always @(posedge clk) begin
    sch_slot_wr_slot <= slot_sel;
    slot_wr_layer    <= head_layer;
    for (wr_bank = 0; wr_bank < BGN_LANES; wr_bank = wr_bank + 1) begin
      if (dir_live[wr_bank] && !second_q) begin
        sch_slot_wr_addr[wr_bank*ROW_W+:ROW_W] <= dir_row[wr_bank];
        sch_slot_wr_data[wr_bank*6+:6] <= dir_dec[wr_bank];
      end else begin
        sch_slot_wr_addr[wr_bank*ROW_W+:ROW_W] <= col_row;
        sch_slot_wr_data[wr_bank*6+:6] <= wrap_dec[wr_bank];
      end
    end
  end

  assign slot_idle = !head_valid && (sch_slot_wr_en == 16'd0);

endmodule
