// Window of 16 consecutive symbols, modulo Z, taken from a column word.
`include "bgn_size.vh"

module bgn_rot_win16 (
    input  wire [`BGN_SIZE_COL_BITS-1:0] win_col,
    input  wire [     `BGN_SIZE_Z_W-1:0] win_z,
    input  wire [                   7:0] win_base,
    output wire [`BGN_SIZE_ROW_BITS-1:0] win_out
);

  localparam integer SYM_W = 6;
  localparam integer LANES = `BGN_SIZE_Z_MAX;
  localparam integer WIN = 16;
  localparam integer AMT_W = 8;
  localparam integer WRAP_W = 4;
  localparam integer PAD_LANES = WIN + (1 << AMT_W) - 1;

  // Lanes below the wrap point come from the column shifted down by base,
  // the others from the column start shifted up by the wrap point
  wire [AMT_W-1:0] win_wrap = win_z - win_base;

  // DIRECT PART
  // Shift from the top bit down, so each stage keeps only the lanes that
  // the remaining stages can still reach.
  wire [SYM_W*PAD_LANES-1:0] win_padded = {{(SYM_W * (PAD_LANES - LANES)) {1'b0}}, win_col};

  genvar stage;
  generate
    for (stage = 0; stage < AMT_W; stage = stage + 1) begin : g_direct
      localparam integer BIT = AMT_W - 1 - stage;
      localparam integer IN_LANES = WIN + (1 << (BIT + 1)) - 1;
      localparam integer OUT_LANES = WIN + (1 << BIT) - 1;
      wire [ SYM_W*IN_LANES-1:0] stage_in;
      wire [SYM_W*OUT_LANES-1:0] stage_out;

      if (stage == 0) begin : g_first
        assign stage_in = win_padded;
      end else begin : g_next
        assign stage_in = g_direct[stage-1].stage_out;
      end

      assign stage_out = win_base[BIT] ?
          stage_in[SYM_W*(1<<BIT)+:SYM_W*OUT_LANES] : stage_in[0+:SYM_W*OUT_LANES];
    end
  endgenerate

  wire [SYM_W*WIN-1:0] win_direct = g_direct[AMT_W-1].stage_out;

  // WRAPPED PART
  wire [SYM_W*WIN-1:0] win_wrapped[0:WRAP_W];

  assign win_wrapped[0] = win_col[SYM_W*WIN-1:0];

  generate
    for (stage = 0; stage < WRAP_W; stage = stage + 1) begin : g_wrapped
      assign win_wrapped[stage+1] = win_wrap[stage] ?
          (win_wrapped[stage] << (SYM_W << stage)) : win_wrapped[stage];
    end
  endgenerate

  // LANE SELECT
  genvar lane;
  generate
    for (lane = 0; lane < WIN; lane = lane + 1) begin : g_lane
      wire lane_direct = (win_wrap > lane);

      assign win_out[lane*SYM_W+:SYM_W] = lane_direct ?
          win_direct[lane*SYM_W+:SYM_W] : win_wrapped[WRAP_W][lane*SYM_W+:SYM_W];
    end
  endgenerate

endmodule
