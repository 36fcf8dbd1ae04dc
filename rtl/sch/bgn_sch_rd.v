// Read pipeline of the soft engine: first-touch demapping, posterior and c2v reads, v2c and CNU feed.
module bgn_sch_rd (
    clk,
    rst_n,
    rd_live,
    rd_z,
    rd_pages,
    rd_soft,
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
    sch_pg_rd_en,
    sch_pg_rd_pages,
    sch_pg_rd_col,
    cmd_sch_pg_rd_data,
    sch_llr_in_valid,
    sch_llr_in_soft,
    sch_llr_in_bits,
    llr_out_msg,
    mem_rd_pre_valid,
    mem_rd_pre_col,
    mem_rd_pre_base,
    mem_rd_en,
    mem_rd_col,
    mem_rd_base,
    mem_rd_live,
    mem_c2v_rd_en,
    mem_c2v_rd_addr,
    mem_rd_post,
    mem_rd_c2v,
    v2c_in_valid,
    v2c_in_post,
    v2c_in_c2v,
    v2c_in_c2v_zero,
    v2c_in_coef,
    v2c_out_valid,
    v2c_out_msg,
    sch_cnu_in_valid,
    sch_cnu_in_first,
    sch_cnu_in_last,
    sch_cnu_in_msg,
    edge_valid,
    edge_col,
    edge_base,
    edge_live,
    edge_coef,
    edge_c2v_addr,
    edge_layer,
    edge_group,
    edge_last,
    edge_layer_end,
    edge_old_dec,
    rd_busy
);

  `include "bgn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire rd_live;
  input wire [BGN_Z_W-1:0] rd_z;
  input wire [3*BGN_PAGE_W-1:0] rd_pages;
  input wire rd_soft;
  input wire iss_valid;
  input wire [BGN_COL_W-1:0] iss_col;
  input wire [7:0] iss_base;
  input wire [4:0] iss_live;
  input wire [BGN_GF_BITS-1:0] iss_coef;
  input wire iss_first_touch;
  input wire iss_c2v_zero;
  input wire [BGN_C2V_ADDR_W-1:0] iss_c2v_addr;
  input wire [5:0] iss_layer;
  input wire [BGN_GROUP_W-1:0] iss_group;
  input wire iss_edge_first;
  input wire iss_edge_last;
  input wire iss_layer_end;
  output wire sch_pg_rd_en;
  output wire [3*BGN_PAGE_W-1:0] sch_pg_rd_pages;
  output wire [BGN_COL_W-1:0] sch_pg_rd_col;
  input wire [3*BGN_COL_BITS-1:0] cmd_sch_pg_rd_data;
  output wire sch_llr_in_valid;
  output wire sch_llr_in_soft;
  output wire [3*BGN_ROW_BITS-1:0] sch_llr_in_bits;
  input wire [BGN_LANES*BGN_MSG_W-1:0] llr_out_msg;
  output wire mem_rd_pre_valid;
  output wire [BGN_COL_W-1:0] mem_rd_pre_col;
  output wire [7:0] mem_rd_pre_base;
  output wire mem_rd_en;
  output wire [BGN_COL_W-1:0] mem_rd_col;
  output wire [7:0] mem_rd_base;
  output wire [4:0] mem_rd_live;
  output wire mem_c2v_rd_en;
  output wire [BGN_C2V_ADDR_W-1:0] mem_c2v_rd_addr;
  input wire [BGN_LANES*BGN_POST_MSG_W-1:0] mem_rd_post;
  input wire [BGN_LANES*BGN_C2V_W-1:0] mem_rd_c2v;
  output wire v2c_in_valid;
  output wire [BGN_LANES*BGN_POST_MSG_W-1:0] v2c_in_post;
  output wire [BGN_LANES*BGN_C2V_W-1:0] v2c_in_c2v;
  output wire v2c_in_c2v_zero;
  output wire [BGN_GF_BITS-1:0] v2c_in_coef;
  input wire v2c_out_valid;
  input wire [BGN_LANES*BGN_MSG_W-1:0] v2c_out_msg;
  output reg sch_cnu_in_valid;
  output reg sch_cnu_in_first;
  output reg sch_cnu_in_last;
  output reg [BGN_LANES*BGN_MSG_W-1:0] sch_cnu_in_msg;
  output wire edge_valid;
  output wire [BGN_COL_W-1:0] edge_col;
  output wire [7:0] edge_base;
  output wire [4:0] edge_live;
  output wire [BGN_GF_BITS-1:0] edge_coef;
  output wire [BGN_C2V_ADDR_W-1:0] edge_c2v_addr;
  output wire [5:0] edge_layer;
  output wire [BGN_GROUP_W-1:0] edge_group;
  output wire edge_last;
  output wire edge_layer_end;
  output wire [BGN_ROW_BITS-1:0] edge_old_dec;
  output wire rd_busy;

  localparam integer STAGES = 6;
  localparam integer SIDE_W = 1 + 1 + 5;

  // SIDEBAND PIPELINE S0..S5
  reg [STAGES-1:0] s_valid_q;
  reg [BGN_COL_W-1:0] s_col_q[0:STAGES-1];
  reg [7:0] s_base_q[0:STAGES-1];
  reg [4:0] s_live_q[0:STAGES-1];
  reg [BGN_GF_BITS-1:0] s_coef_q[0:STAGES-1];
  reg s_first_touch_q[0:STAGES-1];
  reg s_c2v_zero_q[0:STAGES-1];
  reg [BGN_C2V_ADDR_W-1:0] s_c2v_addr_q[0:STAGES-1];
  reg [5:0] s_layer_q[0:STAGES-1];
  reg [BGN_GROUP_W-1:0] s_group_q[0:STAGES-1];
  reg s_edge_first_q[0:STAGES-1];
  reg s_edge_last_q[0:STAGES-1];
  reg s_layer_end_q[0:STAGES-1];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_valid_q <= {STAGES{1'b0}};
    end else if (!rd_live) begin
      s_valid_q <= {STAGES{1'b0}};
    end else begin
      s_valid_q <= {s_valid_q[STAGES-2:0], iss_valid};
    end
  end

  always @(posedge clk) begin
    s_col_q[0]         <= iss_col;
    s_base_q[0]        <= iss_base;
    s_live_q[0]        <= iss_live;
    s_coef_q[0]        <= iss_coef;
    s_first_touch_q[0] <= iss_first_touch;
    s_c2v_zero_q[0]    <= iss_c2v_zero;
    s_c2v_addr_q[0]    <= iss_c2v_addr;
    s_layer_q[0]       <= iss_layer;
    s_group_q[0]       <= iss_group;
    s_edge_first_q[0]  <= iss_edge_first;
    s_edge_last_q[0]   <= iss_edge_last;
    s_layer_end_q[0]   <= iss_layer_end;
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      s_col_q[stage]         <= s_col_q[stage-1];
      s_base_q[stage]        <= s_base_q[stage-1];
      s_live_q[stage]        <= s_live_q[stage-1];
      s_coef_q[stage]        <= s_coef_q[stage-1];
      s_first_touch_q[stage] <= s_first_touch_q[stage-1];
      s_c2v_zero_q[stage]    <= s_c2v_zero_q[stage-1];
      s_c2v_addr_q[stage]    <= s_c2v_addr_q[stage-1];
      s_layer_q[stage]       <= s_layer_q[stage-1];
      s_group_q[stage]       <= s_group_q[stage-1];
      s_edge_first_q[stage]  <= s_edge_first_q[stage-1];
      s_edge_last_q[stage]   <= s_edge_last_q[stage-1];
      s_layer_end_q[stage]   <= s_layer_end_q[stage-1];
    end
  end

  // S0: PAGE READ
  assign sch_pg_rd_en = s_valid_q[0] && s_first_touch_q[0] && rd_live;
  assign sch_pg_rd_pages = rd_pages;
  assign sch_pg_rd_col = s_col_q[0];

  // S1: READ WINDOWS, THREE PLANES
  wire [BGN_ROW_BITS-1:0] win_plane  [0:2];
  reg  [BGN_ROW_BITS-1:0] win_plane_q[0:2];

  genvar plane;
  generate
    for (plane = 0; plane < 3; plane = plane + 1) begin : g_plane
      bgn_rot_win16 u_win (
          .win_col (cmd_sch_pg_rd_data[plane*BGN_COL_BITS+:BGN_COL_BITS]),
          .win_z   (rd_z),
          .win_base(s_base_q[1]),
          .win_out (win_plane[plane])
      );

      always @(posedge clk) begin
        win_plane_q[plane] <= win_plane[plane];
      end
    end
  endgenerate

  // S2: DEMAPPER INPUT
  assign sch_llr_in_valid = s_valid_q[2] && s_first_touch_q[2] && rd_live;
  assign sch_llr_in_soft  = rd_soft;

  genvar lane;
  generate
    for (lane = 0; lane < BGN_LANES; lane = lane + 1) begin : g_llr_lane
      assign sch_llr_in_bits[lane*18+:18] = {
        win_plane_q[2][lane*6+:6], win_plane_q[1][lane*6+:6], win_plane_q[0][lane*6+:6]
      };
    end
  endgenerate

  // Posterior read controls one stage early, registered per bank in the memories
  assign mem_rd_pre_valid = s_valid_q[2] && !s_first_touch_q[2] && rd_live;
  assign mem_rd_pre_col   = s_col_q[2];
  assign mem_rd_pre_base  = s_base_q[2];

  // S3: MEMORY READS
  assign mem_rd_en        = s_valid_q[3] && !s_first_touch_q[3] && rd_live;
  assign mem_rd_col       = s_col_q[3];
  assign mem_rd_base      = s_base_q[3];
  assign mem_rd_live      = s_live_q[3];
  assign mem_c2v_rd_en    = s_valid_q[3] && !s_c2v_zero_q[3] && rd_live;
  assign mem_c2v_rd_addr  = s_c2v_addr_q[3];

  // S5: V2C INPUT
  // Demapped costs never exceed 62, so they widen to posterior entries without a clamp
  wire [BGN_LANES*BGN_POST_MSG_W-1:0] llr_post;

  genvar entry;
  generate
    for (entry = 0; entry < BGN_LANES * BGN_NM; entry = entry + 1) begin : g_llr_entry
      assign llr_post[entry*BGN_POST_ENTRY_W+:BGN_ENTRY_MSG_W] =
          llr_out_msg[entry*BGN_ENTRY_MSG_W+:BGN_ENTRY_MSG_W];

      if (BGN_POST_W > BGN_COST_W) begin : g_pad
        assign llr_post[entry*BGN_POST_ENTRY_W+BGN_ENTRY_MSG_W+:BGN_POST_W-BGN_COST_W] =
            {(BGN_POST_W - BGN_COST_W) {1'b0}};
      end
    end
  endgenerate

  assign v2c_in_valid    = s_valid_q[5] && rd_live;
  assign v2c_in_post     = s_first_touch_q[5] ? llr_post : mem_rd_post;
  assign v2c_in_c2v      = mem_rd_c2v;
  assign v2c_in_c2v_zero = s_c2v_zero_q[5];
  assign v2c_in_coef     = s_coef_q[5];

  // Edge context for the write-back
  assign edge_valid      = s_valid_q[5] && rd_live;
  assign edge_col        = s_col_q[5];
  assign edge_base       = s_base_q[5];
  assign edge_live       = s_live_q[5];
  assign edge_coef       = s_coef_q[5];
  assign edge_c2v_addr   = s_c2v_addr_q[5];
  assign edge_layer      = s_layer_q[5];
  assign edge_group      = s_group_q[5];
  assign edge_last       = s_edge_last_q[5];
  assign edge_layer_end  = s_layer_end_q[5];

  // A symbol's first write counts from decision zero, as the syndromes start at zero
  generate
    for (lane = 0; lane < BGN_LANES; lane = lane + 1) begin : g_old_dec
      assign edge_old_dec[lane*6+:6] = s_first_touch_q[5] ? 6'd0 : mem_rd_post[lane*BGN_POST_MSG_W+:6];
    end
  endgenerate

  // V2C FRAMING BESIDE THE DATAPATH
  wire side_valid;
  wire [SIDE_W-1:0] side_head;

  bgn_sch_queue #(
      .WIDTH (SIDE_W),
      .DEPTH (16),
      .ADDR_W(4)
  ) u_side (
      .clk            (clk),
      .rst_n          (rst_n),
      .queue_flush    (1'b0),
      .queue_push     (s_valid_q[5] && rd_live),
      .queue_push_data({s_edge_first_q[5], s_edge_last_q[5], s_live_q[5]}),
      .queue_pop      (v2c_out_valid),
      .queue_valid    (side_valid),
      .queue_head     (side_head)
  );

  wire side_first = side_head[6];
  wire side_last = side_head[5];
  wire [4:0] side_live = side_head[4:0];

  // CNU INPUT
  // Lanes past check Z-1 carry a fixed sorted message with cost 0 at entry 0,
  // since the CNU requires a legal message on every lane
  wire [BGN_MSG_W-1:0] masked_msg;

  generate
    for (lane = 0; lane < BGN_NM; lane = lane + 1) begin : g_masked_entry
      localparam [BGN_GF_BITS-1:0] SYMBOL = lane;
      assign masked_msg[lane*BGN_ENTRY_MSG_W+:BGN_ENTRY_MSG_W] = {{BGN_COST_W{1'b0}}, SYMBOL};
    end
  endgenerate

  wire cnu_take = v2c_out_valid && rd_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_cnu_in_valid <= 1'b0;
      sch_cnu_in_first <= 1'b0;
      sch_cnu_in_last  <= 1'b0;
    end else begin
      sch_cnu_in_valid <= cnu_take;
      sch_cnu_in_first <= cnu_take && side_first;
      sch_cnu_in_last  <= cnu_take && side_last;
    end
  end

  generate
    for (lane = 0; lane < BGN_LANES; lane = lane + 1) begin : g_cnu_lane
      localparam [4:0] LANE = lane;
      always @(posedge clk) begin
        sch_cnu_in_msg[lane*BGN_MSG_W+:BGN_MSG_W] <= (LANE < side_live) ?
            v2c_out_msg[lane*BGN_MSG_W+:BGN_MSG_W] : masked_msg;
      end
    end
  endgenerate

  assign rd_busy = (|s_valid_q) || side_valid;

endmodule
