// Reads the data columns of an output slot and packs them into 256-bit beats.
`include "bgn_size.vh"

module bgn_dma_gearbox (
    input wire clk,
    input wire rst_n,
    input wire gb_start,  // pulse, job fields valid with it
    input wire [`BGN_SIZE_Z_W-1:0] gb_z,
    input wire [`BGN_SIZE_NB_W-1:0] gb_cols,  // data columns, Nb - 2
    input wire [`BGN_SIZE_BEATS_W-1:0] gb_beats,  // ceil(D / 32)
    input wire [`BGN_SIZE_BYTES_W-1:0] gb_last_bytes,  // bytes of the last beat, 1 to 32
    input wire [3:0] gb_addr_lo,  // beat address of the first beat, modulo 16
    output wire gb_active,  // columns or beats still to produce
    output wire gb_busy,  // active, or beats waiting at the output
    output wire gb_release,  // last column consumed, the slot may be reused
    output wire gb_rd_en,
    output wire [`BGN_SIZE_COL_W-1:0] gb_rd_col,
    input wire [`BGN_SIZE_COL_BITS-1:0] gb_rd_data,  // column word, held until the next gb_rd_en
    input wire gb_rd_valid,  // gb_rd_data is ready, one or more cycles after gb_rd_en
    output wire gb_out_valid,
    input wire gb_out_ready,
    output wire [`BGN_SIZE_AXI_DATA_W-1:0] gb_out_data,
    output wire [`BGN_SIZE_BYTES_W-1:0] gb_out_bytes,
    output wire gb_out_first,
    output wire gb_out_last,
    output wire gb_out_burst_last  // last beat before a 512-byte boundary or of the job
);

  `include "bgn_defs.vh"

  localparam integer BEAT_W = BGN_AXI_DATA_W;
  localparam integer BEAT_BYTES = BGN_BEAT_BYTES;
  localparam integer COL_W = BGN_COL_BITS;
  localparam integer LANES = BGN_Z_MAX;
  localparam integer SHIFT_W = 8;  // a column lands below bit 256
  localparam integer BUF_W = COL_W + BEAT_W;
  localparam integer FILL_W = $clog2(BUF_W + BEAT_W);  // also holds the two-beat mark
  localparam integer BEAT_CNT_W = BGN_BEATS_W;
  localparam integer BYTES_W = BGN_BYTES_W;
  localparam integer OUT_W = BEAT_W + BYTES_W + 3;
  localparam integer OUT_DEPTH = 2;

  localparam [FILL_W-1:0] FILL_BEAT = BEAT_W[FILL_W-1:0];
  localparam [FILL_W-1:0] FILL_TWO_BEATS = 2 * FILL_BEAT;

  // JOB STATE
  reg                      gb_active_q;
  reg     [   BGN_Z_W-1:0] gb_z_q;
  reg     [  BGN_NB_W-1:0] gb_cols_q;
  reg     [BEAT_CNT_W-1:0] gb_beats_q;
  reg     [   BYTES_W-1:0] gb_last_bytes_q;
  reg     [     LANES-1:0] gb_lane_mask_q;
  reg     [ BGN_COL_W-1:0] gb_rd_col_q;  // next column to request
  reg     [           5:0] gb_merged_q;  // columns merged so far
  reg                      gb_pending_q;  // the RAM output holds an unmerged column
  reg     [BEAT_CNT_W-1:0] gb_beat_q;  // beats emitted
  reg     [           3:0] gb_beat_addr_q;  // beat address of the next beat, modulo 16
  reg     [     BUF_W-1:0] gb_buf_q;
  reg     [    FILL_W-1:0] gb_fill_q;

  wire                     gb_fifo_ready;

  // Lane c of a column is kept only when c < Z
  reg     [     LANES-1:0] gb_lane_mask;
  integer                  l;
  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      gb_lane_mask[l] = (l < gb_z);
    end
  end

  reg [COL_W-1:0] gb_col_mask;
  integer b;
  always @(*) begin
    for (b = 0; b < COL_W; b = b + 1) begin
      gb_col_mask[b] = gb_lane_mask_q[b/BGN_GF_BITS];
    end
  end

  // EMIT AND MERGE
  wire gb_cols_done = (gb_merged_q == gb_cols_q);
  wire gb_beats_left = (gb_beat_q != gb_beats_q);
  wire gb_final_beat = (gb_beat_q == gb_beats_q - 8'd1);
  wire gb_emit = gb_active_q && gb_beats_left && gb_fifo_ready &&
      ((gb_fill_q >= FILL_BEAT) || gb_cols_done);

  // Popping a beat never changes the low 8 bits of the fill, so they are the landing offset
  wire gb_merge = gb_pending_q && gb_rd_valid &&
      ((gb_fill_q < FILL_BEAT) || (gb_emit && (gb_fill_q < FILL_TWO_BEATS)));
  wire [SHIFT_W-1:0] gb_offset = gb_fill_q[SHIFT_W-1:0];
  wire [BUF_W-1:0] gb_col_ext = {{BEAT_W{1'b0}}, gb_rd_data & gb_col_mask};
  wire [BUF_W-1:0] gb_col_placed = gb_col_ext << gb_offset;
  wire [BUF_W-1:0] gb_buf_popped = gb_emit ? {{BEAT_W{1'b0}}, gb_buf_q[BUF_W-1:BEAT_W]} : gb_buf_q;
  wire [FILL_W-1:0] gb_z_wide = {{(FILL_W - BGN_Z_W) {1'b0}}, gb_z_q};
  wire [FILL_W-1:0] gb_col_bits = (gb_z_wide << 1) + (gb_z_wide << 2);  // 6 Z
  wire [FILL_W-1:0] gb_fill_popped = gb_emit ? gb_fill_q - FILL_BEAT : gb_fill_q;

  assign gb_rd_en   = gb_active_q && (gb_rd_col_q != gb_cols_q) && (!gb_pending_q || gb_merge);
  assign gb_rd_col  = gb_rd_col_q;
  assign gb_release = gb_merge && (gb_merged_q == gb_cols_q - 6'd1);

  // Job ends once the last beat has left and the last column has been taken
  wire gb_job_end = gb_active_q && !gb_beats_left && gb_cols_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gb_active_q     <= 1'b0;
      gb_z_q          <= 8'd0;
      gb_cols_q       <= 6'd0;
      gb_beats_q      <= {BEAT_CNT_W{1'b0}};
      gb_last_bytes_q <= {BYTES_W{1'b0}};
      gb_lane_mask_q  <= {LANES{1'b0}};
      gb_rd_col_q     <= 6'd0;
      gb_merged_q     <= 6'd0;
      gb_pending_q    <= 1'b0;
      gb_beat_q       <= {BEAT_CNT_W{1'b0}};
      gb_beat_addr_q  <= 4'd0;
      gb_buf_q        <= {BUF_W{1'b0}};
      gb_fill_q       <= {FILL_W{1'b0}};
    end else if (gb_start) begin
      gb_active_q     <= 1'b1;
      gb_z_q          <= gb_z;
      gb_cols_q       <= gb_cols;
      gb_beats_q      <= gb_beats;
      gb_last_bytes_q <= gb_last_bytes;
      gb_lane_mask_q  <= gb_lane_mask;
      gb_rd_col_q     <= 6'd0;
      gb_merged_q     <= 6'd0;
      gb_pending_q    <= 1'b0;
      gb_beat_q       <= {BEAT_CNT_W{1'b0}};
      gb_beat_addr_q  <= gb_addr_lo;
      gb_buf_q        <= {BUF_W{1'b0}};
      gb_fill_q       <= {FILL_W{1'b0}};
    end else if (gb_active_q) begin
      if (gb_rd_en) begin
        gb_rd_col_q <= gb_rd_col_q + 6'd1;
      end
      gb_pending_q <= gb_rd_en || (gb_pending_q && !gb_merge);
      if (gb_merge) begin
        gb_merged_q <= gb_merged_q + 6'd1;
      end
      if (gb_emit) begin
        gb_beat_q      <= gb_beat_q + 8'd1;
        gb_beat_addr_q <= gb_beat_addr_q + 4'd1;
      end
      gb_buf_q  <= gb_buf_popped | (gb_merge ? gb_col_placed : {BUF_W{1'b0}});
      gb_fill_q <= gb_fill_popped + (gb_merge ? gb_col_bits : {FILL_W{1'b0}});
      if (gb_job_end) begin
        gb_active_q <= 1'b0;
      end
    end
  end

  // OUTPUT BEAT
  // Bytes past D in the last beat are zeroed, so pad bits never leave the slot
  wire [BYTES_W-1:0] gb_bytes = gb_final_beat ? gb_last_bytes_q : BEAT_BYTES[BYTES_W-1:0];
  reg [BEAT_W-1:0] gb_byte_mask;
  integer m;
  always @(*) begin
    for (m = 0; m < BEAT_W; m = m + 1) begin
      gb_byte_mask[m] = ((m / 8) < gb_bytes);
    end
  end

  wire [OUT_W-1:0] gb_fifo_in = {
    gb_final_beat || (gb_beat_addr_q == 4'hF),
    gb_final_beat,
    (gb_beat_q == {BEAT_CNT_W{1'b0}}),
    gb_bytes,
    gb_buf_q[BEAT_W-1:0] & gb_byte_mask
  };
  wire [OUT_W-1:0] gb_fifo_out;
  wire [1:0] gb_fifo_count;

  bgn_fifo #(
      .WIDTH (OUT_W),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(1)
  ) u_out_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (gb_emit),
      .fifo_in_ready (gb_fifo_ready),
      .fifo_in_data  (gb_fifo_in),
      .fifo_out_valid(gb_out_valid),
      .fifo_out_ready(gb_out_ready),
      .fifo_out_data (gb_fifo_out),
      .fifo_count    (gb_fifo_count)
  );

  assign gb_out_data       = gb_fifo_out[BEAT_W-1:0];
  assign gb_out_bytes      = gb_fifo_out[BEAT_W+:BYTES_W];
  assign gb_out_first      = gb_fifo_out[BEAT_W+BYTES_W];
  assign gb_out_last       = gb_fifo_out[BEAT_W+BYTES_W+1];
  assign gb_out_burst_last = gb_fifo_out[BEAT_W+BYTES_W+2];

  assign gb_active         = gb_active_q;
  assign gb_busy           = gb_active_q || (gb_fifo_count != 2'd0);

endmodule
