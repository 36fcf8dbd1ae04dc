// Sorts the eight patterns of one three-bit half symbol by (cost, pattern).
module bgn_llr_half (
    input  wire [ 2:0] half_hard,  // hard decisions of the three bits
    input  wire [14:0] half_mag,   // bit LLR magnitudes, 5 bits each
    output wire [47:0] half_cost,  // sorted costs, rank r at [6r+5:6r]
    output wire [23:0] half_sym    // sorted patterns, rank r at [3r+2:3r]
);

  localparam integer BITS = 3;
  localparam integer PATTERNS = 8;
  localparam integer MAG_W = 5;
  localparam integer COST_W = 6;
  localparam integer RANK_W = 3;
  localparam [COST_W-1:0] COST_CLAMP = 6'd63;

  // PATTERN COSTS
  // Costs clamp at 63. Every candidate that can reach the 17 best costs at
  // most 62, so the clamp never changes a result.
  reg [COST_W-1:0] pattern_cost[0:PATTERNS-1];
  reg [COST_W:0] cost_sum;
  integer cx;
  integer cb;

  always @(*) begin
    for (cx = 0; cx < PATTERNS; cx = cx + 1) begin
      cost_sum = {(COST_W + 1) {1'b0}};
      for (cb = 0; cb < BITS; cb = cb + 1) begin
        if (cx[cb] != half_hard[cb]) begin
          cost_sum = cost_sum + {2'b00, half_mag[cb*MAG_W+:MAG_W]};
        end
      end
      pattern_cost[cx] = cost_sum[COST_W] ? COST_CLAMP : cost_sum[COST_W-1:0];
    end
  end

  // RANKS
  // Pattern ry precedes pattern rx when its cost is lower, or equal with ry < rx
  reg [PATTERNS-1:0] precedes[0:PATTERNS-1];
  reg [RANK_W-1:0] pattern_rank[0:PATTERNS-1];
  integer rx;
  integer ry;

  always @(*) begin
    for (rx = 0; rx < PATTERNS; rx = rx + 1) begin
      precedes[rx] = {PATTERNS{1'b0}};
    end
    for (rx = 1; rx < PATTERNS; rx = rx + 1) begin
      for (ry = 0; ry < rx; ry = ry + 1) begin
        precedes[rx][ry] = (pattern_cost[ry] <= pattern_cost[rx]);
        precedes[ry][rx] = !precedes[rx][ry];
      end
    end
    for (rx = 0; rx < PATTERNS; rx = rx + 1) begin
      pattern_rank[rx] = {RANK_W{1'b0}};
      for (ry = 0; ry < PATTERNS; ry = ry + 1) begin
        pattern_rank[rx] = pattern_rank[rx] + {{(RANK_W - 1) {1'b0}}, precedes[rx][ry]};
      end
    end
  end

  // SORTED OUTPUT
  reg [COST_W*PATTERNS-1:0] sorted_cost;
  reg [BITS*PATTERNS-1:0] sorted_sym;
  integer r;
  integer sx;

  always @(*) begin
    sorted_cost = {(COST_W * PATTERNS) {1'b0}};
    sorted_sym  = {(BITS * PATTERNS) {1'b0}};
    for (r = 0; r < PATTERNS; r = r + 1) begin
      for (sx = 0; sx < PATTERNS; sx = sx + 1) begin
        if (pattern_rank[sx] == r[RANK_W-1:0]) begin
          sorted_cost[r*COST_W+:COST_W] = sorted_cost[r*COST_W+:COST_W] | pattern_cost[sx];
          sorted_sym[r*BITS+:BITS]      = sorted_sym[r*BITS+:BITS] | sx[BITS-1:0];
        end
      end
    end
  end

  assign half_cost = sorted_cost;
  assign half_sym  = sorted_sym;

endmodule
