// Group sequencer and column scoreboard of the soft engine.
module bgn_sch_seq (
    clk,
    rst_n,
    seq_start,
    seq_enable,
    seq_z,
    seq_groups,
    seq_start0,
    seq_start1,
    seq_degree0,
    seq_degree1,
    seq_last_layer,
    seq_list0,
    seq_list1,
    seq_desc,
    seq_stamp_valid,
    seq_stamp_col,
    seq_stamp_group,
    seq_stamp_layer,
    iss_valid,
    iss_col,
    iss_base,
    iss_live,
    iss_coef,
    iss_first_touch,
    iss_c2v_zero,
    iss_c2v_addr,
    iss_layer,
    iss_group,
    iss_edge_first,
    iss_edge_last,
    iss_layer_end,
    seq_busy
);

  `include "bgn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire seq_start;
  input wire seq_enable;
  input wire [BGN_Z_W-1:0] seq_z;
  input wire [BGN_GROUP_W-1:0] seq_groups;
  input wire [BGN_GROUP_W-1:0] seq_start0;
  input wire [BGN_GROUP_W-1:0] seq_start1;
  input wire [5:0] seq_degree0;
  input wire [5:0] seq_degree1;
  input wire [5:0] seq_last_layer;
  input wire [BGN_COL_LIST_W-1:0] seq_list0;
  input wire [BGN_COL_LIST_W-1:0] seq_list1;
  input wire [BGN_DESC_TABLE_W-1:0] seq_desc;
  input wire seq_stamp_valid;
  input wire [BGN_COL_W-1:0] seq_stamp_col;
  input wire [BGN_GROUP_W-1:0] seq_stamp_group;
  input wire [2:0] seq_stamp_layer;
  output reg iss_valid;
  output reg [BGN_COL_W-1:0] iss_col;
  output reg [7:0] iss_base;
  output reg [4:0] iss_live;
  output reg [BGN_GF_BITS-1:0] iss_coef;
  output reg iss_first_touch;
  output reg iss_c2v_zero;
  output reg [BGN_C2V_ADDR_W-1:0] iss_c2v_addr;
  output reg [5:0] iss_layer;
  output reg [BGN_GROUP_W-1:0] iss_group;
  output reg iss_edge_first;
  output reg iss_edge_last;
  output reg iss_layer_end;
  output wire seq_busy;

  localparam integer STAMP_W = 3;
  localparam integer STAMPS = BGN_NB_MAX * BGN_GROUPS_MAX;
  localparam integer C2V_LAYER_EDGES = BGN_GROUPS_MAX * BGN_NB_MAX;  // records of one layer
  localparam integer GROUP_IDX_W = $clog2(BGN_GROUPS_MAX);  // indexes the groups of a window
  localparam [STAMP_W-1:0] STAMP_CLEAR = 3'd7;  // reads as one layer before layer 0

  // Shared enable of every stage: the scoreboard stage holds them all
  wire adv;

  // A: LAYER, GROUP AND EDGE COUNTERS
  reg a_active_q;
  reg [5:0] a_layer_q;
  reg [BGN_GROUP_W-1:0] a_group_idx_q;
  reg [BGN_GROUP_W-1:0] a_group_q;
  reg [5:0] a_edge_q;

  wire a_odd = a_layer_q[0];
  wire [5:0] a_degree = a_odd ? seq_degree1 : seq_degree0;
  wire a_edge_last = (a_edge_q == a_degree - 6'd1);
  wire a_group_last = (a_group_idx_q == seq_groups - 4'd1);
  wire [5:0] a_list_idx = a_odd ? (a_degree - 6'd1 - a_edge_q) : a_edge_q;
  wire [BGN_COL_W-1:0] a_col = a_odd ? seq_list1[a_list_idx*6+:6] : seq_list0[a_list_idx*6+:6];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_active_q    <= 1'b0;
      a_layer_q     <= 6'd0;
      a_group_idx_q <= 4'd0;
      a_group_q     <= 4'd0;
      a_edge_q      <= 6'd0;
    end else if (seq_start) begin
      a_active_q    <= 1'b1;
      a_layer_q     <= 6'd0;
      a_group_idx_q <= 4'd0;
      a_group_q     <= seq_start0;
      a_edge_q      <= 6'd0;
    end else if (!seq_enable) begin
      a_active_q <= 1'b0;
    end else if (adv && a_active_q) begin
      if (!a_edge_last) begin
        a_edge_q <= a_edge_q + 6'd1;
      end else begin
        a_edge_q <= 6'd0;
        if (!a_group_last) begin
          a_group_idx_q <= a_group_idx_q + 4'd1;
          a_group_q     <= (a_group_q == seq_groups - 4'd1) ? 4'd0 : a_group_q + 4'd1;
        end else begin
          a_group_idx_q <= 4'd0;
          a_group_q     <= a_odd ? seq_start0 : seq_start1;
          a_layer_q     <= a_layer_q + 6'd1;
          if (a_layer_q == seq_last_layer) begin
            a_active_q <= 1'b0;
          end
        end
      end
    end
  end

  // B: COLUMN
  reg b_valid_q;
  reg [5:0] b_layer_q;
  reg [BGN_GROUP_W-1:0] b_group_q;
  reg [5:0] b_edge_q;
  reg [BGN_COL_W-1:0] b_col_q;
  reg b_edge_last_q;
  reg b_group_last_q;

  // C: DESCRIPTOR
  wire [BGN_COLDESC_W-1:0] b_desc = seq_desc[b_col_q*BGN_COLDESC_W+:BGN_COLDESC_W];
  wire b_odd = b_layer_q[0];
  wire [BGN_ENTRY_VALUE_W-1:0] b_entry =
      b_odd ? b_desc[BGN_ENTRY_W+:BGN_ENTRY_VALUE_W] : b_desc[0+:BGN_ENTRY_VALUE_W];
  wire [BGN_ENTRY_W-1:0] b_other =
      b_odd ? b_desc[0+:BGN_ENTRY_W] : b_desc[BGN_ENTRY_W+:BGN_ENTRY_W];
  wire b_other_nz = b_other[BGN_ENTRY_NZ_BIT];
  wire [BGN_SHIFT_W-1:0] b_shift = b_entry[BGN_ENTRY_SHIFT_LSB+:BGN_SHIFT_W];
  wire [7:0] b_group_first = {b_group_q, 4'd0};
  wire [7:0] b_rest = seq_z - b_group_first;
  wire [BGN_C2V_ADDR_W-1:0] b_group_rec =
      {{(BGN_C2V_ADDR_W - 4) {1'b0}}, b_group_q} * BGN_NB_MAX[BGN_C2V_ADDR_W-1:0];
  wire [BGN_C2V_ADDR_W-1:0] b_c2v_addr =
      (b_odd ? C2V_LAYER_EDGES[BGN_C2V_ADDR_W-1:0] : {BGN_C2V_ADDR_W{1'b0}}) + b_group_rec +
      {{(BGN_C2V_ADDR_W - 6) {1'b0}}, b_edge_q};

  reg c_valid_q;
  reg [5:0] c_layer_q;
  reg [BGN_GROUP_W-1:0] c_group_q;
  reg [BGN_COL_W-1:0] c_col_q;
  reg c_edge_first_q;
  reg c_edge_last_q;
  reg c_group_last_q;
  reg [8:0] c_sum_q;
  reg [BGN_SHIFT_W-1:0] c_src_shift_q;
  reg [2:0] c_src_layer_q;
  reg [4:0] c_live_q;
  reg [BGN_GF_BITS-1:0] c_coef_q;
  reg c_first_touch_q;
  reg [BGN_C2V_ADDR_W-1:0] c_c2v_addr_q;

  // D: WINDOW BASE
  wire [8:0] c_wrapped = c_sum_q - {1'b0, seq_z};
  wire [7:0] c_base = c_wrapped[8] ? c_sum_q[7:0] : c_wrapped[7:0];

  reg d_valid_q;
  reg [5:0] d_layer_q;
  reg [BGN_GROUP_W-1:0] d_group_q;
  reg [BGN_COL_W-1:0] d_col_q;
  reg d_edge_first_q;
  reg d_edge_last_q;
  reg d_group_last_q;
  reg [7:0] d_base_q;
  reg [BGN_SHIFT_W-1:0] d_src_shift_q;
  reg [2:0] d_src_layer_q;
  reg [4:0] d_live_q;
  reg [BGN_GF_BITS-1:0] d_coef_q;
  reg d_first_touch_q;
  reg [BGN_C2V_ADDR_W-1:0] d_c2v_addr_q;

  // E: SOURCE CHECK OF LANE 0
  wire [8:0] d_r0_direct = {1'b0, d_base_q} - {1'b0, d_src_shift_q};
  wire [7:0] d_r0 = d_r0_direct[8] ? (d_r0_direct[7:0] + seq_z) : d_r0_direct[7:0];
  wire [8:0] d_span = {1'b0, seq_z} - {1'b0, d_base_q};
  wire d_conflict = (seq_z[3:0] != 4'd0) && (d_span < {4'd0, d_live_q}) &&
      ({1'b0, seq_z[3:0]} < d_live_q);

  reg e_valid_q;
  reg [5:0] e_layer_q;
  reg [BGN_GROUP_W-1:0] e_group_q;
  reg [BGN_COL_W-1:0] e_col_q;
  reg e_edge_first_q;
  reg e_edge_last_q;
  reg e_group_last_q;
  reg [7:0] e_base_q;
  reg [7:0] e_r0_q;
  reg [2:0] e_src_layer_q;
  reg [4:0] e_live_q;
  reg [BGN_GF_BITS-1:0] e_coef_q;
  reg e_first_touch_q;
  reg [BGN_C2V_ADDR_W-1:0] e_c2v_addr_q;
  reg e_conflict_q;

  // F: SOURCE GROUPS
  // The live checks of a window map to at most three groups of the source layer:
  // the group of lane 0, the next one, and group 0 when they wrap past Z
  wire [8:0] e_span_end = {1'b0, e_r0_q} + {4'd0, e_live_q} - 9'd1;
  wire e_wraps = (e_span_end >= {1'b0, seq_z});
  wire [BGN_GROUP_W-1:0] e_group_a = e_r0_q[7:4];
  wire [GROUP_IDX_W-1:0] e_group_b = e_group_a[GROUP_IDX_W-1:0] + 1'b1;
  wire e_need_b = e_wraps ? (e_group_a != seq_groups - 4'd1) : (e_span_end[7:4] != e_group_a);
  reg [BGN_GROUPS_MAX-1:0] e_need;

  always @(*) begin
    e_need = {BGN_GROUPS_MAX{1'b0}};
    e_need[e_group_a[GROUP_IDX_W-1:0]] = 1'b1;
    if (e_need_b) begin
      e_need[e_group_b] = 1'b1;
    end
    if (e_wraps) begin
      e_need[0] = 1'b1;
    end
  end

  reg f_valid_q;
  reg [5:0] f_layer_q;
  reg [BGN_GROUP_W-1:0] f_group_q;
  reg [BGN_COL_W-1:0] f_col_q;
  reg f_edge_first_q;
  reg f_edge_last_q;
  reg f_group_last_q;
  reg [7:0] f_base_q;
  reg [2:0] f_src_layer_q;
  reg [4:0] f_live_q;
  reg [BGN_GF_BITS-1:0] f_coef_q;
  reg f_first_touch_q;
  reg [BGN_C2V_ADDR_W-1:0] f_c2v_addr_q;
  reg f_conflict_q;
  reg [BGN_GROUPS_MAX-1:0] f_need_q;

  // SCOREBOARD
  reg [STAMP_W-1:0] stamp_q[0:STAMPS-1];
  reg [BGN_GROUPS_MAX-1:0] f_fresh;
  reg [STAMP_W-1:0] f_age;
  integer group;
  integer idx;

  // A source group is fresh once its stamp has reached the source layer; it
  // can be one or two layers ahead when that group already wrote this layer
  always @(*) begin
    for (group = 0; group < BGN_GROUPS_MAX; group = group + 1) begin
      f_age = stamp_q[f_col_q*BGN_GROUPS_MAX+group] - f_src_layer_q;
      f_fresh[group] = (f_age <= 3'd2);
    end
  end

  wire f_ready = f_first_touch_q || &(f_fresh | ~f_need_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (idx = 0; idx < STAMPS; idx = idx + 1) begin
        stamp_q[idx] <= STAMP_CLEAR;
      end
    end else if (seq_start) begin
      for (idx = 0; idx < STAMPS; idx = idx + 1) begin
        stamp_q[idx] <= STAMP_CLEAR;
      end
    end else if (seq_stamp_valid) begin
      stamp_q[seq_stamp_col*BGN_GROUPS_MAX+{28'd0, seq_stamp_group}] <= seq_stamp_layer;
    end
  end

  // IDLE SLOTS AFTER SPLIT WRITES
  // A check whose windows need a second slot write is followed by as many idle
  // slots, plus the degree drop at a layer end, so the CNU output leaves a gap
  // for those writes before the next check's outputs
  reg [5:0] split_count_q;
  reg [6:0] idle_count_q;
  wire f_fire = f_valid_q && f_ready && seq_enable && (idle_count_q == 7'd0);
  wire [5:0] f_split_sum = (f_edge_first_q ? 6'd0 : split_count_q) + {5'd0, f_conflict_q};
  wire [5:0] f_degree = f_layer_q[0] ? seq_degree1 : seq_degree0;
  wire [5:0] f_degree_next = f_layer_q[0] ? seq_degree0 : seq_degree1;
  wire [5:0] f_degree_drop = (f_group_last_q && f_degree > f_degree_next) ?
      f_degree - f_degree_next : 6'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_count_q <= 6'd0;
      idle_count_q  <= 7'd0;
    end else if (seq_start) begin
      split_count_q <= 6'd0;
      idle_count_q  <= 7'd0;
    end else if (f_fire) begin
      split_count_q <= f_split_sum;
      if (f_edge_last_q && f_split_sum != 6'd0) begin
        idle_count_q <= {1'b0, f_split_sum} + {1'b0, f_degree_drop};
      end
    end else if (idle_count_q != 7'd0) begin
      idle_count_q <= idle_count_q - 7'd1;
    end
  end

  assign adv = seq_enable && (!f_valid_q || f_fire);

  // STAGE REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
      f_valid_q <= 1'b0;
    end else if (!seq_enable || seq_start) begin
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
      f_valid_q <= 1'b0;
    end else if (adv) begin
      b_valid_q <= a_active_q;
      c_valid_q <= b_valid_q;
      d_valid_q <= c_valid_q;
      e_valid_q <= d_valid_q;
      f_valid_q <= e_valid_q;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      b_layer_q       <= a_layer_q;
      b_group_q       <= a_group_q;
      b_edge_q        <= a_edge_q;
      b_col_q         <= a_col;
      b_edge_last_q   <= a_edge_last;
      b_group_last_q  <= a_group_last;

      c_layer_q       <= b_layer_q;
      c_group_q       <= b_group_q;
      c_col_q         <= b_col_q;
      c_edge_first_q  <= (b_edge_q == 6'd0);
      c_edge_last_q   <= b_edge_last_q;
      c_group_last_q  <= b_group_last_q;
      c_sum_q         <= {1'b0, b_group_first} + {1'b0, b_shift};
      c_src_shift_q   <= b_other_nz ? b_other[BGN_ENTRY_SHIFT_LSB+:BGN_SHIFT_W] : b_shift;
      c_src_layer_q   <= b_layer_q[2:0] - (b_other_nz ? 3'd1 : 3'd2);
      c_live_q        <= (b_rest >= 8'd16) ? 5'd16 : b_rest[4:0];
      c_coef_q        <= b_entry[BGN_ENTRY_COEF_LSB+:BGN_GF_BITS];
      c_first_touch_q <= (b_layer_q[5:1] == 5'd0) && (!b_odd || !b_desc[BGN_ENTRY_NZ_BIT]);
      c_c2v_addr_q    <= b_c2v_addr;

      d_layer_q       <= c_layer_q;
      d_group_q       <= c_group_q;
      d_col_q         <= c_col_q;
      d_edge_first_q  <= c_edge_first_q;
      d_edge_last_q   <= c_edge_last_q;
      d_group_last_q  <= c_group_last_q;
      d_base_q        <= c_base;
      d_src_shift_q   <= c_src_shift_q;
      d_src_layer_q   <= c_src_layer_q;
      d_live_q        <= c_live_q;
      d_coef_q        <= c_coef_q;
      d_first_touch_q <= c_first_touch_q;
      d_c2v_addr_q    <= c_c2v_addr_q;

      e_layer_q       <= d_layer_q;
      e_group_q       <= d_group_q;
      e_col_q         <= d_col_q;
      e_edge_first_q  <= d_edge_first_q;
      e_edge_last_q   <= d_edge_last_q;
      e_group_last_q  <= d_group_last_q;
      e_base_q        <= d_base_q;
      e_r0_q          <= d_r0;
      e_src_layer_q   <= d_src_layer_q;
      e_live_q        <= d_live_q;
      e_coef_q        <= d_coef_q;
      e_first_touch_q <= d_first_touch_q;
      e_c2v_addr_q    <= d_c2v_addr_q;
      e_conflict_q    <= d_conflict;

      f_layer_q       <= e_layer_q;
      f_group_q       <= e_group_q;
      f_col_q         <= e_col_q;
      f_edge_first_q  <= e_edge_first_q;
      f_edge_last_q   <= e_edge_last_q;
      f_group_last_q  <= e_group_last_q;
      f_base_q        <= e_base_q;
      f_src_layer_q   <= e_src_layer_q;
      f_live_q        <= e_live_q;
      f_coef_q        <= e_coef_q;
      f_first_touch_q <= e_first_touch_q;
      f_c2v_addr_q    <= e_c2v_addr_q;
      f_conflict_q    <= e_conflict_q;
      f_need_q        <= e_need;
    end
  end

  // ISSUE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_valid <= 1'b0;
    end else begin
      iss_valid <= f_fire && !seq_start;
    end
  end

  always @(posedge clk) begin
    if (f_fire) begin
      iss_col         <= f_col_q;
      iss_base        <= f_base_q;
      iss_live        <= f_live_q;
      iss_coef        <= f_coef_q;
      iss_first_touch <= f_first_touch_q;
      iss_c2v_zero    <= (f_layer_q[5:1] == 5'd0);
      iss_c2v_addr    <= f_c2v_addr_q;
      iss_layer       <= f_layer_q;
      iss_group       <= f_group_q;
      iss_edge_first  <= f_edge_first_q;
      iss_edge_last   <= f_edge_last_q;
      iss_layer_end   <= f_group_last_q && f_edge_first_q;
    end
  end

  assign seq_busy = a_active_q || b_valid_q || c_valid_q || d_valid_q || e_valid_q || f_valid_q;

endmodule
