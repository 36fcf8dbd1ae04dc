// Places sixteen consecutive check updates at a start row of a Z-row syndrome, wrapping at Z.
`include "bgn_size.vh"

module bgn_sch_syn_rot (
    input  wire [`BGN_SIZE_ROW_BITS-1:0] rot_lanes,  // lane l goes to row (start + l) mod Z
    input  wire [                   7:0] rot_start,
    input  wire [                   7:0] rot_wrap,   // Z - start, at least 1
    output wire [`BGN_SIZE_COL_BITS-1:0] rot_out
);

  `include "bgn_defs.vh"

  localparam integer SYM_W = BGN_GF_BITS;
  localparam integer WIN = 16;
  localparam integer ROWS = BGN_Z_MAX;
  localparam integer BLOCKS = ROWS / WIN;
  localparam integer FINE_W = 4;

  // DIRECT AND WRAPPED LANES
  // Lanes at or past the wrap point belong to rows 0.. and are cut from
  // the direct part, so no row at or above Z is ever written.
  wire [SYM_W*WIN-1:0] direct_lanes;
  wire [SYM_W*WIN-1:0] wrapped_lanes;
  wire                 wraps = (rot_wrap < WIN[7:0]);

  genvar lane;
  generate
    for (lane = 0; lane < WIN; lane = lane + 1) begin : g_lane
      assign direct_lanes[lane*SYM_W+:SYM_W] = (rot_wrap > lane) ?
          rot_lanes[lane*SYM_W+:SYM_W] : {SYM_W{1'b0}};
    end
  endgenerate

  assign wrapped_lanes = wraps ? (rot_lanes >> (SYM_W * rot_wrap[FINE_W-1:0])) : {(SYM_W * WIN) {1'b0}};

  // FINE SHIFT
  wire [2*SYM_W*WIN-1:0] fine = {{(SYM_W * WIN) {1'b0}}, direct_lanes} << (SYM_W * rot_start[FINE_W-1:0]);

  // BLOCK PLACEMENT
  // The upper half of the fine window lands one block above the lower half
  wire [7-FINE_W:0] start_block = rot_start[7:FINE_W];

  genvar block;
  generate
    for (block = 0; block < BLOCKS; block = block + 1) begin : g_block
      wire [SYM_W*WIN-1:0] low_part = (start_block == block) ? fine[0+:SYM_W*WIN] : {(SYM_W * WIN) {1'b0}};
      wire [SYM_W*WIN-1:0] high_part;

      if (block == 0) begin : g_first
        assign high_part = wrapped_lanes;
      end else begin : g_next
        assign high_part = (start_block == block - 1) ? fine[SYM_W*WIN+:SYM_W*WIN] : {(SYM_W * WIN) {1'b0}};
      end

      assign rot_out[block*SYM_W*WIN+:SYM_W*WIN] = low_part | high_part;
    end
  endgenerate

endmodule
