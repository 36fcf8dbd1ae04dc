// One lane of the variable-node update, from returned c2v to stored c2v and new posterior.
module bgn_sch_vnu_lane (
    clk,
    lane_c2v,
    lane_v2c,
    lane_coef_inv,
    lane_c2v_word,
    lane_post,
    lane_floor,
    lane_dec
);

  `include "bgn_defs.vh"

  input wire clk;
  input wire [BGN_MSG_W-1:0] lane_c2v;  // from the CNU, check domain
  input wire [BGN_MSG_W-1:0] lane_v2c;  // check domain
  input wire [BGN_GF_BITS-1:0] lane_coef_inv;  // h^-1
  output wire [BGN_C2V_W-1:0] lane_c2v_word;
  output wire [BGN_POST_MSG_W-1:0] lane_post;
  output wire [BGN_POST_W-1:0] lane_floor;
  output wire [BGN_GF_BITS-1:0] lane_dec;

  localparam integer ENTRIES = BGN_NM;
  localparam integer CANDS = 2 * ENTRIES;  // v2c entries, then c2v entries
  localparam integer SYM_W = BGN_GF_BITS;
  localparam integer COST_W = BGN_COST_W;
  localparam integer ENTRY_W = BGN_ENTRY_MSG_W;
  localparam integer INC_W = BGN_INC_W;
  localparam integer IDX_W = BGN_NM_W;
  localparam integer SUM_W = COST_W + 1;
  localparam integer POST_COST_W = BGN_POST_W;
  localparam integer POST_ENTRY_W = BGN_POST_ENTRY_W;
  localparam integer CLAMP_W = ((SUM_W > POST_COST_W) ? SUM_W : POST_COST_W) + 1;
  localparam integer RANK_W = 5;
  localparam [INC_W-1:0] INC_MAX = {INC_W{1'b1}};

  // FIELDS
  wire [ SYM_W-1:0] c2v_sym_s0 [0:ENTRIES-1];
  wire [COST_W-1:0] c2v_cost_s0[0:ENTRIES-1];
  wire [ SYM_W-1:0] v2c_sym_s0 [0:ENTRIES-1];
  wire [ SYM_W-1:0] c2v_var_s0 [0:ENTRIES-1];
  wire [ SYM_W-1:0] v2c_var_s0 [0:ENTRIES-1];

  genvar k;
  generate
    for (k = 0; k < ENTRIES; k = k + 1) begin : g_field
      assign c2v_sym_s0[k]  = lane_c2v[k*ENTRY_W+:SYM_W];
      assign c2v_cost_s0[k] = lane_c2v[k*ENTRY_W+SYM_W+:COST_W];
      assign v2c_sym_s0[k]  = lane_v2c[k*ENTRY_W+:SYM_W];

      bgn_gf_mul u_c2v_div (
          .gf_a(c2v_sym_s0[k]),
          .gf_b(lane_coef_inv),
          .gf_p(c2v_var_s0[k])
      );

      bgn_gf_mul u_v2c_div (
          .gf_a(v2c_sym_s0[k]),
          .gf_b(lane_coef_inv),
          .gf_p(v2c_var_s0[k])
      );
    end
  endgenerate

  // COMPRESS AND DECOMPRESS, STAGE 1
  // The update must see the costs as stored, so the increments are summed
  // back at once. A repeated symbol is compaction fill and gets a zero
  // increment, so the fill reads back at the last kept cost. Increments are
  // never negative, so the prefix sum is clamped once instead of per step.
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

  reg     [INC_W*(ENTRIES-1)-1:0] inc_s0;
  reg     [           COST_W-1:0] dec_cost_s0  [0:ENTRIES-1];
  reg     [         PREFIX_W-1:0] dec_prefix_s0[0:ENTRIES-1];
  reg     [            SUM_W-1:0] step_s0;
  integer                         i;

  always @(*) begin
    dec_prefix_s0[0] = {PREFIX_W{1'b0}};
    dec_cost_s0[0]   = {COST_W{1'b0}};
    for (i = 1; i < ENTRIES; i = i + 1) begin
      step_s0 = {1'b0, c2v_cost_s0[i]} - {1'b0, c2v_cost_s0[i-1]};
      if (c2v_sym_s0[i] == c2v_sym_s0[i-1]) begin
        inc_s0[(i-1)*INC_W+:INC_W] = {INC_W{1'b0}};
      end else if (step_s0 > {{(SUM_W - INC_W) {1'b0}}, INC_MAX}) begin
        inc_s0[(i-1)*INC_W+:INC_W] = INC_MAX;
      end else begin
        inc_s0[(i-1)*INC_W+:INC_W] = step_s0[INC_W-1:0];
      end
      dec_prefix_s0[i] = dec_prefix_s0[i-1]
          + {{(PREFIX_W - INC_W) {1'b0}}, inc_s0[(i-1)*INC_W+:INC_W]};
      dec_cost_s0[i] = (dec_prefix_s0[i] > BGN_COST_MAX[PREFIX_W-1:0]) ?
          BGN_COST_MAX[COST_W-1:0] : dec_prefix_s0[i][COST_W-1:0];
    end
  end

  // SYMBOL MATCHES
  // Multiplying by h^-1 keeps equality, so matches use the check-domain
  // symbols and run beside the dividers.
  reg [ENTRIES-1:0] v2c_hit_s0;  // v2c symbol occurs in the c2v
  reg [IDX_W-1:0] v2c_hit_idx_s0[0:ENTRIES-1];  // its first c2v position
  reg [ENTRIES-1:0] v2c_first_s0;  // first occurrence within the v2c
  reg [ENTRIES-1:0] c2v_new_s0;  // first occurrence, absent from the v2c
  integer a;
  integer b;

  always @(*) begin
    v2c_hit_s0   = {ENTRIES{1'b0}};
    v2c_first_s0 = {ENTRIES{1'b1}};
    c2v_new_s0   = {ENTRIES{1'b1}};
    for (a = 0; a < ENTRIES; a = a + 1) begin
      v2c_hit_idx_s0[a] = {IDX_W{1'b0}};
      for (b = ENTRIES - 1; b >= 0; b = b - 1) begin
        if (v2c_sym_s0[a] == c2v_sym_s0[b]) begin
          v2c_hit_s0[a] = 1'b1;
          v2c_hit_idx_s0[a] = b[IDX_W-1:0];
          c2v_new_s0[b] = 1'b0;
        end
      end
      for (b = 0; b < a; b = b + 1) begin
        if (v2c_sym_s0[a] == v2c_sym_s0[b]) begin
          v2c_first_s0[a] = 1'b0;
        end
        if (c2v_sym_s0[a] == c2v_sym_s0[b]) begin
          c2v_new_s0[a] = 1'b0;
        end
      end
    end
  end

  reg     [INC_W*(ENTRIES-1)-1:0] inc_s1;
  reg     [           COST_W-1:0] dec_cost_s1   [0:ENTRIES-1];
  reg     [            SYM_W-1:0] c2v_var_s1    [0:ENTRIES-1];
  reg     [            SYM_W-1:0] v2c_var_s1    [0:ENTRIES-1];
  reg     [           COST_W-1:0] v2c_cost_s1   [0:ENTRIES-1];
  reg     [          ENTRIES-1:0] v2c_hit_s1;
  reg     [            IDX_W-1:0] v2c_hit_idx_s1[0:ENTRIES-1];
  reg     [          ENTRIES-1:0] v2c_first_s1;
  reg     [          ENTRIES-1:0] c2v_new_s1;
  integer                         e;

  always @(posedge clk) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      dec_cost_s1[e]    <= dec_cost_s0[e];
      c2v_var_s1[e]     <= c2v_var_s0[e];
      v2c_var_s1[e]     <= v2c_var_s0[e];
      v2c_cost_s1[e]    <= lane_v2c[e*ENTRY_W+SYM_W+:COST_W];
      v2c_hit_idx_s1[e] <= v2c_hit_idx_s0[e];
    end
    inc_s1       <= inc_s0;
    v2c_hit_s1   <= v2c_hit_s0;
    v2c_first_s1 <= v2c_first_s0;
    c2v_new_s1   <= c2v_new_s0;
  end

  // CANDIDATE SUMS, STAGE 2
  // A symbol missing from a message takes that message's entry 15 cost
  wire [SUM_W-1:0] cand_sum_s1[0:CANDS-1];
  wire [SYM_W-1:0] cand_sym_s1[0:CANDS-1];
  wire [CANDS-1:0] cand_valid_s1;
  wire [COST_W-1:0] v2c_floor_s1 = v2c_cost_s1[ENTRIES-1];
  wire [COST_W-1:0] c2v_floor_s1 = dec_cost_s1[ENTRIES-1];

  generate
    for (k = 0; k < ENTRIES; k = k + 1) begin : g_cand
      wire [COST_W-1:0] c2v_part = v2c_hit_s1[k] ? dec_cost_s1[v2c_hit_idx_s1[k]] : c2v_floor_s1;

      assign cand_sum_s1[k] = {1'b0, v2c_cost_s1[k]} + {1'b0, c2v_part};
      assign cand_sym_s1[k] = v2c_var_s1[k];
      assign cand_valid_s1[k] = v2c_first_s1[k];

      assign cand_sum_s1[ENTRIES+k] = {1'b0, v2c_floor_s1} + {1'b0, dec_cost_s1[k]};
      assign cand_sym_s1[ENTRIES+k] = c2v_var_s1[k];
      assign cand_valid_s1[ENTRIES+k] = c2v_new_s1[k];
    end
  endgenerate

  // STABLE RANK
  // Bit j of before_s1[c] is set when live candidate j sorts ahead of c.
  // The c2v candidates share the v2c floor over nondecreasing costs, so
  // among themselves they are already in order and need no comparator.
  wire [CANDS-1:0] before_s1[0:CANDS-1];

  genvar c;
  genvar j;
  generate
    for (c = 0; c < CANDS; c = c + 1) begin : g_row
      for (j = 0; j < CANDS; j = j + 1) begin : g_col
        if (j == c) begin : g_self
          assign before_s1[c][j] = 1'b0;
        end else if (j >= ENTRIES && c >= ENTRIES) begin : g_ordered
          assign before_s1[c][j] = cand_valid_s1[j] && (j < c);
        end else if (j < c) begin : g_compare
          assign before_s1[c][j] = cand_valid_s1[j] && (cand_sum_s1[j] <= cand_sum_s1[c]);
        end else begin : g_mirror
          assign before_s1[c][j] = cand_valid_s1[j] && (cand_sum_s1[j] < cand_sum_s1[c]);
        end
      end
    end
  endgenerate

  function automatic [RANK_W-1:0] count_ones;
    input [CANDS-1:0] bits;
    integer index;
    begin
      count_ones = {RANK_W{1'b0}};
      for (index = 0; index < CANDS; index = index + 1) begin
        count_ones = count_ones + {{(RANK_W - 1) {1'b0}}, bits[index]};
      end
    end
  endfunction

  reg     [            SUM_W-1:0] cand_sum_s2   [0:CANDS-1];
  reg     [            SYM_W-1:0] cand_sym_s2   [0:CANDS-1];
  reg     [           RANK_W-1:0] cand_rank_s2  [0:CANDS-1];
  reg     [            CANDS-1:0] cand_valid_s2;
  reg     [            SUM_W-1:0] floor_sum_s2;
  reg     [INC_W*(ENTRIES-1)-1:0] inc_s2;
  reg     [    SYM_W*ENTRIES-1:0] c2v_var_s2;
  integer                         r;

  always @(posedge clk) begin
    for (r = 0; r < CANDS; r = r + 1) begin
      cand_sum_s2[r]  <= cand_sum_s1[r];
      cand_sym_s2[r]  <= cand_sym_s1[r];
      cand_rank_s2[r] <= count_ones(before_s1[r]);
    end
    for (r = 0; r < ENTRIES; r = r + 1) begin
      c2v_var_s2[r*SYM_W+:SYM_W] <= c2v_var_s1[r];
    end
    cand_valid_s2 <= cand_valid_s1;
    floor_sum_s2  <= {1'b0, v2c_floor_s1} + {1'b0, c2v_floor_s1};
    inc_s2        <= inc_s1;
  end

  // GATHER, STAGE 3
  // Rank p picks entry p, rank 16 gives the 17th value for the floor
  localparam integer KEEP = ENTRIES + 1;

  reg     [SUM_W-1:0] pick_sum_s2   [0:KEEP-1];
  reg     [SYM_W-1:0] pick_sym_s2   [0:KEEP-1];
  reg     [ KEEP-1:0] pick_valid_s2;
  integer             p;
  integer             q;

  always @(*) begin
    for (p = 0; p < KEEP; p = p + 1) begin
      pick_sum_s2[p]   = {SUM_W{1'b0}};
      pick_sym_s2[p]   = {SYM_W{1'b0}};
      pick_valid_s2[p] = 1'b0;
      for (q = 0; q < CANDS; q = q + 1) begin
        if (cand_valid_s2[q] && cand_rank_s2[q] == p[RANK_W-1:0]) begin
          pick_sum_s2[p]   = pick_sum_s2[p] | cand_sum_s2[q];
          pick_sym_s2[p]   = pick_sym_s2[p] | cand_sym_s2[q];
          pick_valid_s2[p] = 1'b1;
        end
      end
    end
  end

  // NORMALIZE
  reg     [      SUM_W-1:0] offset_s2;
  reg     [POST_COST_W-1:0] post_cost_s2  [0:ENTRIES-1];
  reg     [      SUM_W-1:0] floor_diff_s2;
  reg     [      SUM_W-1:0] tail_diff_s2;
  reg     [POST_COST_W-1:0] floor_s2;
  integer                   t;

  // Posterior costs clamp at the posterior maximum, which a sum of two
  // message costs reaches only while the posterior is no wider than a message
  function automatic [POST_COST_W-1:0] clamp_cost;
    input [SUM_W-1:0] value;
    reg [CLAMP_W-1:0] wide;
    begin
      wide = {{(CLAMP_W - SUM_W) {1'b0}}, value};
      clamp_cost = (wide > BGN_POST_MAX[CLAMP_W-1:0]) ?
          BGN_POST_MAX[POST_COST_W-1:0] : wide[POST_COST_W-1:0];
    end
  endfunction

  always @(*) begin
    for (t = 0; t < ENTRIES; t = t + 1) begin
      offset_s2 = pick_sum_s2[t] - pick_sum_s2[0];
      post_cost_s2[t] = clamp_cost(offset_s2);
    end
    floor_diff_s2 = floor_sum_s2 - pick_sum_s2[0];
    tail_diff_s2  = pick_sum_s2[ENTRIES] - pick_sum_s2[0];
    if (pick_valid_s2[ENTRIES] && tail_diff_s2 < floor_diff_s2) begin
      floor_diff_s2 = tail_diff_s2;
    end
    floor_s2 = clamp_cost(floor_diff_s2);
  end

  reg     [POST_ENTRY_W*ENTRIES-1:0] post_s3;
  reg     [         POST_COST_W-1:0] floor_s3;
  reg     [           BGN_C2V_W-1:0] c2v_word_s3;
  integer                            o;

  always @(posedge clk) begin
    for (o = 0; o < ENTRIES; o = o + 1) begin
      post_s3[o*POST_ENTRY_W+:POST_ENTRY_W] <= {post_cost_s2[o], pick_sym_s2[o]};
    end
    floor_s3    <= floor_s2;
    c2v_word_s3 <= {inc_s2, c2v_var_s2};
  end

  assign lane_post     = post_s3;
  assign lane_floor    = floor_s3;
  assign lane_dec      = post_s3[SYM_W-1:0];
  assign lane_c2v_word = c2v_word_s3;

endmodule
