// Output pass of the fast path: slot claim, data columns, flip counts and result.
`include "bgn_size.vh"

module bgn_hdd_out (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            out_load,
    input  wire [     `BGN_SIZE_RES_W-1:0] out_load_res,
    input  wire [      `BGN_SIZE_NB_W-1:0] out_load_nb,
    output wire                            out_idle,
    output wire                            out_slot_wait,
    output wire                            out_reading,
    output wire                            out_rd_en,
    output wire [     `BGN_SIZE_COL_W-1:0] out_rd_col,
    input  wire [  `BGN_SIZE_COL_BITS-1:0] out_dec_o1,
    input  wire [  `BGN_SIZE_COL_BITS-1:0] out_hard_o1,
    input  wire [`BGN_SIZE_FAST_SLOTS-1:0] dma_slot_free,
    output reg  [`BGN_SIZE_FAST_SLOTS-1:0] hdd_slot_claim,
    output reg                             hdd_slot_wr_en,
    output reg                             hdd_slot_wr_slot,
    output reg  [     `BGN_SIZE_COL_W-1:0] hdd_slot_wr_col,
    output reg  [  `BGN_SIZE_COL_BITS-1:0] hdd_slot_wr_data,
    output wire                            hdd_res_valid,
    input  wire                            dma_res_ready,
    output wire [     `BGN_SIZE_RES_W-1:0] hdd_res_data
);

  `undef BGN_DEFS_VH
  `include "bgn_defs.vh"

  localparam integer COUNT_W = $clog2(BGN_COL_BITS + 1);  // set bits of one column word
  localparam [BGN_NB_W-1:0] PARITY_COLS = 2;
  localparam [2:0] OUT_IDLE = 3'd0;
  localparam [2:0] OUT_SLOT = 3'd1;
  localparam [2:0] OUT_SWEEP = 3'd2;
  localparam [2:0] OUT_COUNT = 3'd3;
  localparam [2:0] OUT_RESULT = 3'd4;

  reg  [               2:0] out_state_q;
  reg  [     BGN_RES_W-1:0] out_res_q;
  reg  [      BGN_NB_W-1:0] out_nb_q;
  reg  [     BGN_COL_W-1:0] out_col_q;
  reg  [BGN_FAST_SLOTS-1:0] slot_pending_q;
  reg  [    BGN_FLIP_W-1:0] flips01_q;
  reg  [    BGN_FLIP_W-1:0] flips10_q;

  wire                      out_has_data = out_load_res[BGN_RES_DATA_BIT];
  wire                      sweep_last = (out_col_q == out_nb_q - 1'b1);

  // SLOT CHOICE
  // A claimed slot stays reserved here until the output path shows it busy,
  // because its free flag may lag the claim by a cycle.
  wire [BGN_FAST_SLOTS-1:0] slot_avail = dma_slot_free & ~slot_pending_q;
  wire                      slot_found = |slot_avail;
  wire                      slot_pick = !slot_avail[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_pending_q <= {BGN_FAST_SLOTS{1'b0}};
      hdd_slot_claim <= {BGN_FAST_SLOTS{1'b0}};
    end else begin
      hdd_slot_claim <= {BGN_FAST_SLOTS{1'b0}};
      slot_pending_q <= slot_pending_q & dma_slot_free;
      if (out_state_q == OUT_SLOT && slot_found) begin
        hdd_slot_claim[slot_pick] <= 1'b1;
        slot_pending_q[slot_pick] <= 1'b1;
      end
    end
  end

  // SWEEP PIPELINE
  reg                  valid_o1;
  reg                  first_o1;
  reg                  last_o1;
  reg  [BGN_COL_W-1:0] col_o1;
  reg                  valid_o2;
  reg                  first_o2;
  reg                  last_o2;
  reg                  valid_o3;
  reg                  first_o3;
  reg                  last_o3;
  wire [  COUNT_W-1:0] count01_o3;
  wire [  COUNT_W-1:0] count10_o3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_o1       <= 1'b0;
      valid_o2       <= 1'b0;
      valid_o3       <= 1'b0;
      hdd_slot_wr_en <= 1'b0;
    end else begin
      valid_o1       <= out_rd_en;
      valid_o2       <= valid_o1;
      valid_o3       <= valid_o2;
      hdd_slot_wr_en <= valid_o1 && (col_o1 < out_nb_q - PARITY_COLS);
    end
  end

  always @(posedge clk) begin
    if (out_rd_en) begin
      first_o1 <= (out_col_q == {BGN_COL_W{1'b0}});
      last_o1  <= sweep_last;
      col_o1   <= out_col_q;
    end
    first_o2 <= first_o1;
    last_o2  <= last_o1;
    first_o3 <= first_o2;
    last_o3  <= last_o2;
    if (valid_o1) begin
      hdd_slot_wr_slot <= out_res_q[BGN_RES_SLOT_BIT];
      hdd_slot_wr_col  <= col_o1;
      hdd_slot_wr_data <= out_dec_o1;
    end
  end

  assign out_rd_en  = (out_state_q == OUT_SWEEP);
  assign out_rd_col = out_col_q;

  // FLIP COUNTS
  bgn_hdd_popcount #(
      .WIDTH  (BGN_COL_BITS),
      .GROUP  (48),
      .COUNT_W(COUNT_W)
  ) u_count01 (
      .clk         (clk),
      .rst_n       (rst_n),
      .pop_en_s0   (valid_o1),
      .pop_bits_s0 (~out_hard_o1 & out_dec_o1),
      .pop_count_s2(count01_o3)
  );

  bgn_hdd_popcount #(
      .WIDTH  (BGN_COL_BITS),
      .GROUP  (48),
      .COUNT_W(COUNT_W)
  ) u_count10 (
      .clk         (clk),
      .rst_n       (rst_n),
      .pop_en_s0   (valid_o1),
      .pop_bits_s0 (out_hard_o1 & ~out_dec_o1),
      .pop_count_s2(count10_o3)
  );

  wire [BGN_FLIP_W-1:0] flips01_next = (first_o3 ? {BGN_FLIP_W{1'b0}} : flips01_q) +
      {{(BGN_FLIP_W - COUNT_W) {1'b0}}, count01_o3};
  wire [BGN_FLIP_W-1:0] flips10_next = (first_o3 ? {BGN_FLIP_W{1'b0}} : flips10_q) +
      {{(BGN_FLIP_W - COUNT_W) {1'b0}}, count10_o3};

  always @(posedge clk) begin
    if (valid_o3) begin
      flips01_q <= flips01_next;
      flips10_q <= flips10_next;
    end
  end

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_state_q <= OUT_IDLE;
      out_col_q   <= {BGN_COL_W{1'b0}};
    end else begin
      case (out_state_q)
        OUT_IDLE: begin
          if (out_load) begin
            out_state_q <= out_has_data ? OUT_SLOT : OUT_RESULT;
          end
        end
        OUT_SLOT: begin
          if (slot_found) begin
            out_state_q <= OUT_SWEEP;
            out_col_q   <= {BGN_COL_W{1'b0}};
          end
        end
        OUT_SWEEP: begin
          out_col_q <= out_col_q + 1'b1;
          if (sweep_last) begin
            out_state_q <= OUT_COUNT;
          end
        end
        OUT_COUNT: begin
          if (valid_o3 && last_o3) begin
            out_state_q <= OUT_RESULT;
          end
        end
        OUT_RESULT: begin
          if (dma_res_ready) begin
            out_state_q <= OUT_IDLE;
          end
        end
        default: out_state_q <= OUT_IDLE;
      endcase
    end
  end

  // RESULT WORD
  always @(posedge clk) begin
    if (out_state_q == OUT_IDLE && out_load) begin
      out_res_q <= out_load_res;
      out_nb_q  <= out_load_nb;
    end
    if (out_state_q == OUT_SLOT && slot_found) begin
      out_res_q[BGN_RES_SLOT_BIT] <= slot_pick;
    end
    if (out_state_q == OUT_COUNT && valid_o3 && last_o3) begin
      out_res_q[BGN_RES_F01_LSB+:BGN_FLIP_W] <= flips01_next;
      out_res_q[BGN_RES_F10_LSB+:BGN_FLIP_W] <= flips10_next;
    end
  end

  assign out_idle      = (out_state_q == OUT_IDLE);
  assign out_slot_wait = (out_state_q == OUT_SLOT);
  assign out_reading   = (out_state_q == OUT_SWEEP);
  assign hdd_res_valid = (out_state_q == OUT_RESULT);
  assign hdd_res_data  = out_res_q;

endmodule
