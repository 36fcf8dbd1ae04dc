// One lane of the v2c former, from posterior and old c2v to a sorted check-domain message.
module bgn_sch_v2c_lane (
    clk,
    lane_post,
    lane_c2v,
    lane_c2v_zero,
    lane_coef,
    lane_msg
);

  `include "bgn_defs.vh"

  input wire clk;
  input wire [BGN_POST_MSG_W-1:0] lane_post;  // entries {cost, symbol}, entry 0 at the LSB
  input wire [BGN_C2V_W-1:0] lane_c2v;  // stored c2v, variable domain
  input wire lane_c2v_zero;
  input wire [BGN_GF_BITS-1:0] lane_coef;
  output wire [BGN_MSG_W-1:0] lane_msg;

  localparam integer ENTRIES = BGN_NM;
  localparam integer SYM_W = BGN_GF_BITS;
  localparam integer COST_W = BGN_COST_W;
  localparam integer ENTRY_W = BGN_ENTRY_MSG_W;
  localparam integer INC_W = BGN_INC_W;
  localparam integer INC_LSB = ENTRIES * SYM_W;
  localparam integer POST_COST_W = BGN_POST_W;
  localparam integer POST_ENTRY_W = BGN_POST_ENTRY_W;
  localparam integer DIFF_W = POST_COST_W + 1;  // signed, -127 up to the posterior maximum
  localparam integer RANK_W = BGN_NM_W;

  // DECOMPRESS, STAGE 1
  // Increments are never negative, so clamping every partial sum at the
  // message maximum equals clamping the plain prefix sum once. The prefix
  // chain therefore carries no saturation and is one bit wider instead.
  function automatic integer width_of;
    input integer value;
    integer w;
    begin
      width_of = 1;
      for (w = 1; w < 31; w = w + 1) begin
        if ((1 << w) <= value) begin
          width_of = w + 1;
        end
      end
    end
  endfunction

  localparam integer PREFIX_MAX = (ENTRIES - 1) * BGN_INC_MAX;
  localparam integer PREFIX_W = (width_of(PREFIX_MAX) > COST_W) ? width_of(PREFIX_MAX) : COST_W + 1;

  reg     [  COST_W-1:0] old_cost_s0  [0:ENTRIES-1];
  reg     [PREFIX_W-1:0] old_prefix_s0[0:ENTRIES-1];
  integer                k;

  always @(*) begin
    old_prefix_s0[0] = {PREFIX_W{1'b0}};
    old_cost_s0[0]   = {COST_W{1'b0}};
    for (k = 1; k < ENTRIES; k = k + 1) begin
      old_prefix_s0[k] = old_prefix_s0[k-1]
          + {{(PREFIX_W - INC_W) {1'b0}}, lane_c2v[INC_LSB+(k-1)*INC_W+:INC_W]};
      old_cost_s0[k] = (old_prefix_s0[k] > BGN_COST_MAX[PREFIX_W-1:0]) ?
          BGN_COST_MAX[COST_W-1:0] : old_prefix_s0[k][COST_W-1:0];
    end
  end

  // OLD COST LOOKUP
  // First occurrence of the posterior symbol in the old c2v, else its floor
  reg     [ COST_W-1:0] lookup_cost_s0[0:ENTRIES-1];
  reg     [ DIFF_W-1:0] diff_s0       [0:ENTRIES-1];
  reg     [ENTRIES-1:0] match_s0;
  reg     [ENTRIES-1:0] first_s0;
  integer               p;
  integer               m;

  always @(*) begin
    for (p = 0; p < ENTRIES; p = p + 1) begin
      for (m = 0; m < ENTRIES; m = m + 1) begin
        match_s0[m] = (lane_post[p*POST_ENTRY_W+:SYM_W] == lane_c2v[m*SYM_W+:SYM_W]);
      end
      first_s0 = match_s0 & ~(match_s0 - 1'b1);
      lookup_cost_s0[p] = (match_s0 == {ENTRIES{1'b0}}) ? old_cost_s0[ENTRIES-1] : {COST_W{1'b0}};
      for (m = 0; m < ENTRIES; m = m + 1) begin
        lookup_cost_s0[p] = lookup_cost_s0[p] | ({COST_W{first_s0[m]}} & old_cost_s0[m]);
      end
      if (lane_c2v_zero) begin
        lookup_cost_s0[p] = {COST_W{1'b0}};
      end
      diff_s0[p] = {1'b0, lane_post[p*POST_ENTRY_W+SYM_W+:POST_COST_W]}
          - {{(DIFF_W - COST_W) {1'b0}}, lookup_cost_s0[p]};
    end
  end

  reg     [DIFF_W-1:0] diff_s1 [0:ENTRIES-1];
  reg     [ SYM_W-1:0] sym_s1  [0:ENTRIES-1];
  reg     [ SYM_W-1:0] coef_s1;
  integer              e;

  always @(posedge clk) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      diff_s1[e] <= diff_s0[e];
      sym_s1[e]  <= lane_post[e*POST_ENTRY_W+:SYM_W];
    end
    coef_s1 <= lane_coef;
  end

  // NORMALIZE, STAGE 2
  // Signed minimum by a balanced tree, then the shift to cost 0 and the clamp
  localparam integer TREE_NODES = 2 * ENTRIES - 1;

  wire [DIFF_W-1:0] min_tree_s1[0:TREE_NODES-1];

  genvar node;
  generate
    for (node = 0; node < TREE_NODES; node = node + 1) begin : g_min
      if (node >= ENTRIES - 1) begin : g_leaf
        assign min_tree_s1[node] = diff_s1[node-(ENTRIES-1)];
      end else begin : g_inner
        wire [DIFF_W-1:0] left = min_tree_s1[2*node+1];
        wire [DIFF_W-1:0] right = min_tree_s1[2*node+2];

        assign min_tree_s1[node] = ($signed(right) < $signed(left)) ? right : left;
      end
    end
  endgenerate

  reg     [DIFF_W-1:0] shifted_s1;
  reg     [COST_W-1:0] cost_s1    [0:ENTRIES-1];
  integer              n;

  // Old c2v costs never exceed the message maximum, so the spread of the
  // differences fits DIFF_W bits unsigned
  always @(*) begin
    for (n = 0; n < ENTRIES; n = n + 1) begin
      shifted_s1 = diff_s1[n] - min_tree_s1[0];
      cost_s1[n] = (shifted_s1 > BGN_COST_MAX[DIFF_W-1:0]) ?
          BGN_COST_MAX[COST_W-1:0] : shifted_s1[COST_W-1:0];
    end
  end

  reg     [COST_W-1:0] cost_s2 [0:ENTRIES-1];
  reg     [ SYM_W-1:0] sym_s2  [0:ENTRIES-1];
  reg     [ SYM_W-1:0] coef_s2;
  integer              f;

  always @(posedge clk) begin
    for (f = 0; f < ENTRIES; f = f + 1) begin
      cost_s2[f] <= cost_s1[f];
      sym_s2[f]  <= sym_s1[f];
    end
    coef_s2 <= coef_s1;
  end

  // STABLE RANK, STAGE 3
  // Bit j of before_s2[i] is set when entry j sorts ahead of entry i
  wire [ENTRIES-1:0] before_s2[0:ENTRIES-1];

  genvar i;
  genvar j;
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_row
      for (j = 0; j < ENTRIES; j = j + 1) begin : g_col
        if (j == i) begin : g_self
          assign before_s2[i][j] = 1'b0;
        end else if (j < i) begin : g_compare
          assign before_s2[i][j] = (cost_s2[j] <= cost_s2[i]);
        end else begin : g_mirror
          assign before_s2[i][j] = !before_s2[j][i];
        end
      end
    end
  endgenerate

  function automatic [RANK_W-1:0] count_ones;
    input [ENTRIES-1:0] bits;
    integer index;
    begin
      count_ones = {RANK_W{1'b0}};
      for (index = 0; index < ENTRIES; index = index + 1) begin
        count_ones = count_ones + {{(RANK_W - 1) {1'b0}}, bits[index]};
      end
    end
  endfunction

  // SCALE AND GATHER
  wire [ SYM_W-1:0] scaled_s2[0:ENTRIES-1];
  wire [RANK_W-1:0] rank_s2  [0:ENTRIES-1];

  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_scale
      assign rank_s2[i] = count_ones(before_s2[i]);

      bgn_gf_mul u_mul (
          .gf_a(sym_s2[i]),
          .gf_b(coef_s2),
          .gf_p(scaled_s2[i])
      );
    end
  endgenerate

  reg     [ENTRY_W*ENTRIES-1:0] msg_s2;
  integer                       slot;
  integer                       src;

  always @(*) begin
    msg_s2 = {(ENTRY_W * ENTRIES) {1'b0}};
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin
      for (src = 0; src < ENTRIES; src = src + 1) begin
        if (rank_s2[src] == slot[RANK_W-1:0]) begin
          msg_s2[slot*ENTRY_W+:ENTRY_W] = msg_s2[slot*ENTRY_W+:ENTRY_W] | {cost_s2[src], scaled_s2[src]};
        end
      end
    end
  end

  reg [ENTRY_W*ENTRIES-1:0] msg_s3;

  always @(posedge clk) begin
    msg_s3 <= msg_s2;
  end

  assign lane_msg = msg_s3;

endmodule
