// Cyclic rotation of the first Z lanes of a column word.
`include "bgn_size.vh"

module bgn_rot_col #(
    parameter integer LANES = `BGN_SIZE_Z_MAX
) (
    input wire [6*LANES-1:0] rot_in,
    input wire [`BGN_SIZE_Z_W-1:0] rot_z,
    input wire [`BGN_SIZE_SHIFT_W-1:0] rot_shift,
    output wire [6*LANES-1:0] rot_out
);

  localparam integer SYM_W = 6;
  localparam integer COL_W = SYM_W * LANES;
  localparam integer AMT_W = 8;

  // Lane r below the wrap point takes lane r + shift, the rest wrap around to
  // lane r + shift - Z. Lanes at Z and above are zero.
  wire [AMT_W-1:0] rot_wrap = rot_z - rot_shift;

  // BARREL SHIFTS
  wire [COL_W-1:0] rot_right[0:AMT_W];
  wire [COL_W-1:0] rot_left[0:AMT_W];

  assign rot_right[0] = rot_in;
  assign rot_left[0]  = rot_in;

  genvar stage;
  generate
    for (stage = 0; stage < AMT_W; stage = stage + 1) begin : g_stage
      if ((SYM_W << stage) < COL_W) begin : g_shift
        assign rot_right[stage+1] = rot_shift[stage] ?
            (rot_right[stage] >> (SYM_W << stage)) : rot_right[stage];
        assign rot_left[stage+1] = rot_wrap[stage] ?
            (rot_left[stage] << (SYM_W << stage)) : rot_left[stage];
      end else begin : g_clear
        // A narrow word is shifted out completely by this stage
        assign rot_right[stage+1] = rot_shift[stage] ? {COL_W{1'b0}} : rot_right[stage];
        assign rot_left[stage+1]  = rot_wrap[stage] ? {COL_W{1'b0}} : rot_left[stage];
      end
    end
  endgenerate

  // LANE SELECT
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire lane_live = (rot_z > lane);
      wire lane_direct = (rot_wrap > lane);

      assign rot_out[lane*SYM_W+:SYM_W] = !lane_live ? {SYM_W{1'b0}} :
          lane_direct ? rot_right[AMT_W][lane*SYM_W+:SYM_W] :
          rot_left[AMT_W][lane*SYM_W+:SYM_W];
    end
  endgenerate

endmodule
