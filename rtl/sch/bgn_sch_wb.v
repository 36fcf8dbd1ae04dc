// Write-back of the soft engine: edge context, CNU to VNU, posterior, c2v, stamps, syndromes and slot.
module bgn_sch_wb (
    clk,
    rst_n,
    wb_live,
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
    cnu_out_valid,
    cnu_out_first,
    cnu_out_c2v,
    cnu_out_v2c,
    vnu_in_valid,
    vnu_in_c2v,
    vnu_in_v2c,
    vnu_in_coef,
    vnu_out_valid,
    vnu_out_c2v,
    vnu_out_post,
    vnu_out_floor,
    vnu_out_dec,
    wb_desc,
    mem_wr_pre_valid,
    mem_wr_pre_col,
    mem_wr_pre_base,
    mem_wr_pre_live,
    mem_c2v_wr_pre_addr,
    mem_wr_en,
    mem_wr_post,
    mem_c2v_wr_en,
    mem_c2v_wr_data,
    stamp_valid,
    stamp_col,
    stamp_group,
    stamp_layer,
    wb_upd_valid,
    wb_upd_col,
    wb_upd_base,
    wb_upd_desc,
    wb_upd_mask,
    wb_upd_old,
    wb_upd_new,
    wb_upd_last,
    wb_upd_layer,
    wb_upd_live,
    wb_busy
);

  `include "bgn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire wb_live;
  input wire edge_valid;
  input wire [BGN_COL_W-1:0] edge_col;
  input wire [7:0] edge_base;
  input wire [4:0] edge_live;
  input wire [BGN_GF_BITS-1:0] edge_coef;
  input wire [BGN_C2V_ADDR_W-1:0] edge_c2v_addr;
  input wire [5:0] edge_layer;
  input wire [BGN_GROUP_W-1:0] edge_group;
  input wire edge_last;
  input wire edge_layer_end;
  input wire [BGN_ROW_BITS-1:0] edge_old_dec;
  input wire cnu_out_valid;
  input wire cnu_out_first;
  input wire [BGN_LANES*BGN_MSG_W-1:0] cnu_out_c2v;
  input wire [BGN_LANES*BGN_MSG_W-1:0] cnu_out_v2c;
  output wire vnu_in_valid;
  output wire [BGN_LANES*BGN_MSG_W-1:0] vnu_in_c2v;
  output wire [BGN_LANES*BGN_MSG_W-1:0] vnu_in_v2c;
  output wire [BGN_GF_BITS-1:0] vnu_in_coef;
  input wire vnu_out_valid;
  input wire [BGN_LANES*BGN_C2V_W-1:0] vnu_out_c2v;
  input wire [BGN_LANES*BGN_POST_MSG_W-1:0] vnu_out_post;
  input wire [BGN_LANES*BGN_POST_W-1:0] vnu_out_floor;
  input wire [BGN_ROW_BITS-1:0] vnu_out_dec;
  input wire [BGN_DESC_TABLE_W-1:0] wb_desc;
  output wire mem_wr_pre_valid;
  output wire [BGN_COL_W-1:0] mem_wr_pre_col;
  output wire [7:0] mem_wr_pre_base;
  output wire [4:0] mem_wr_pre_live;
  output wire [BGN_C2V_ADDR_W-1:0] mem_c2v_wr_pre_addr;
  output wire mem_wr_en;
  output wire [BGN_LANES*BGN_POST_WORD_W-1:0] mem_wr_post;
  output wire mem_c2v_wr_en;
  output wire [BGN_LANES*BGN_C2V_W-1:0] mem_c2v_wr_data;
  output wire stamp_valid;
  output wire [BGN_COL_W-1:0] stamp_col;
  output wire [BGN_GROUP_W-1:0] stamp_group;
  output wire [2:0] stamp_layer;
  output wire wb_upd_valid;
  output wire [BGN_COL_W-1:0] wb_upd_col;
  output wire [7:0] wb_upd_base;
  output wire [BGN_COLDESC_W-1:0] wb_upd_desc;
  output wire [BGN_LANES-1:0] wb_upd_mask;
  output wire [BGN_ROW_BITS-1:0] wb_upd_old;
  output wire [BGN_ROW_BITS-1:0] wb_upd_new;
  output wire wb_upd_last;
  output wire [5:0] wb_upd_layer;
  output wire [4:0] wb_upd_live;
  output wire wb_busy;

  localparam integer CTX_DEPTH = 128;
  localparam integer CTX_ADDR_W = 7;
  localparam integer CHECKS = 64;
  localparam integer CHECK_ADDR_W = 6;

  // Context fields, low to high
  localparam integer CTX_COL_LSB = 0;
  localparam integer CTX_BASE_LSB = CTX_COL_LSB + 6;
  localparam integer CTX_LIVE_LSB = CTX_BASE_LSB + 8;
  localparam integer CTX_ADDR_LSB = CTX_LIVE_LSB + 5;
  localparam integer CTX_LAYER_LSB = CTX_ADDR_LSB + BGN_C2V_ADDR_W;
  localparam integer CTX_GROUP_LSB = CTX_LAYER_LSB + 6;
  localparam integer CTX_END_BIT = CTX_GROUP_LSB + 4;
  localparam integer CTX_OLD_LSB = CTX_END_BIT + 1;
  localparam integer CTX_COEF_LSB = CTX_OLD_LSB + 96;
  localparam integer SIDE_W = CTX_COEF_LSB;
  localparam integer CTX_W = CTX_COEF_LSB + 6;

  // EDGE CONTEXT STORE
  wire edge_take = edge_valid && wb_live;
  reg [CTX_ADDR_W-1:0] ctx_wr_ptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_wr_ptr_q <= {CTX_ADDR_W{1'b0}};
    end else if (!wb_live) begin
      ctx_wr_ptr_q <= {CTX_ADDR_W{1'b0}};
    end else if (edge_take) begin
      ctx_wr_ptr_q <= ctx_wr_ptr_q + 1'b1;
    end
  end

  wire [CTX_W-1:0] ctx_wr_data = {
    edge_coef,
    edge_old_dec,
    edge_layer_end,
    edge_group,
    edge_layer,
    edge_c2v_addr,
    edge_live,
    edge_base,
    edge_col
  };

  // Last edge of every check not yet returned by the CNU
  /* verilator lint_off UNUSEDSIGNAL */
  wire check_valid;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CTX_ADDR_W-1:0] check_head;
  wire cnu_take = cnu_out_valid && wb_live;

  bgn_sch_queue #(
      .WIDTH (CTX_ADDR_W),
      .DEPTH (CHECKS),
      .ADDR_W(CHECK_ADDR_W)
  ) u_checks (
      .clk            (clk),
      .rst_n          (rst_n),
      .queue_flush    (!wb_live),
      .queue_push     (edge_take && edge_last),
      .queue_push_data(ctx_wr_ptr_q),
      .queue_pop      (cnu_take && cnu_out_first),
      .queue_valid    (check_valid),
      .queue_head     (check_head)
  );

  // The CNU returns a check's edges last first. The next address is counted
  // down ahead of time, so that no decrement lies between the read address
  // and the collision compare in front of the macro write port.
  reg [CTX_ADDR_W-1:0] ctx_rd_next_q;
  wire [CTX_ADDR_W-1:0] ctx_rd_addr = cnu_out_first ? check_head : ctx_rd_next_q;
  wire [CTX_W-1:0] ctx_rd_data;

  always @(posedge clk) begin
    if (cnu_take) begin
      ctx_rd_next_q <= ctx_rd_addr - 1'b1;
    end
  end

  bgn_ram_1r1w #(
      .WIDTH (CTX_W),
      .DEPTH (CTX_DEPTH),
      .ADDR_W(CTX_ADDR_W)
  ) u_ctx (
      .clk        (clk),
      .ram_wr_en  (edge_take),
      .ram_wr_addr(ctx_wr_ptr_q),
      .ram_wr_data(ctx_wr_data),
      .ram_rd_en  (cnu_take),
      .ram_rd_addr(ctx_rd_addr),
      .ram_rd_data(ctx_rd_data)
  );

  // CNU OUTPUT TO VNU
  // The CNU output is registered so that the edge's coefficient, read from the
  // context store, arrives with it
  reg cr_valid_q;
  reg [BGN_LANES*BGN_MSG_W-1:0] cr_c2v_q;
  reg [BGN_LANES*BGN_MSG_W-1:0] cr_v2c_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_valid_q <= 1'b0;
    end else begin
      cr_valid_q <= cnu_take;
    end
  end

  always @(posedge clk) begin
    if (cnu_take) begin
      cr_c2v_q <= cnu_out_c2v;
      cr_v2c_q <= cnu_out_v2c;
    end
  end

  assign vnu_in_valid = cr_valid_q && wb_live;
  assign vnu_in_c2v   = cr_c2v_q;
  assign vnu_in_v2c   = cr_v2c_q;
  assign vnu_in_coef  = ctx_rd_data[CTX_COEF_LSB+:6];

  // VNU SIDEBAND
  // The context travels beside the VNU in a delay line one stage shorter than
  // SCH_VNU_LATENCY and is registered here and in the memories in the cycle
  // before the VNU output, which keeps the write fanout off a queue head. The
  // checker asserts the latency.
  reg side_valid_s1_q;
  reg side_valid_s2_q;
  reg [SIDE_W-1:0] side_s1_q;
  reg [SIDE_W-1:0] side_s2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_s1_q <= 1'b0;
      side_valid_s2_q <= 1'b0;
    end else begin
      side_valid_s1_q <= vnu_in_valid;
      side_valid_s2_q <= side_valid_s1_q;
    end
  end

  always @(posedge clk) begin
    if (vnu_in_valid) begin
      side_s1_q <= ctx_rd_data[SIDE_W-1:0];
    end
    if (side_valid_s1_q) begin
      side_s2_q <= side_s1_q;
    end
  end

  wire [BGN_COL_W-1:0] side_col = side_s2_q[CTX_COL_LSB+:6];
  wire [4:0] side_live = side_s2_q[CTX_LIVE_LSB+:5];
  reg [BGN_LANES-1:0] side_mask;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < BGN_LANES; lane = lane + 1) begin
      side_mask[lane] = (lane < side_live);
    end
  end

  // Early copy for the memories, which register their own bank controls
  assign mem_wr_pre_valid    = side_valid_s2_q;
  assign mem_wr_pre_col      = side_col;
  assign mem_wr_pre_base     = side_s2_q[CTX_BASE_LSB+:8];
  assign mem_wr_pre_live     = side_live;
  assign mem_c2v_wr_pre_addr = side_s2_q[CTX_ADDR_LSB+:BGN_C2V_ADDR_W];

  // WRITE CONTEXT
  reg [SIDE_W-1:0] side_s3_q;
  reg [BGN_LANES-1:0] w_mask_q;
  reg [BGN_COLDESC_W-1:0] w_desc_q;

  always @(posedge clk) begin
    if (side_valid_s2_q) begin
      side_s3_q <= side_s2_q;
      w_mask_q  <= side_mask;
      w_desc_q  <= wb_desc[side_col*BGN_COLDESC_W+:BGN_COLDESC_W];
    end
  end

  // WRITES
  wire w_valid = vnu_out_valid && wb_live;

  genvar post_lane;
  generate
    for (post_lane = 0; post_lane < BGN_LANES; post_lane = post_lane + 1) begin : g_post
      assign mem_wr_post[post_lane*BGN_POST_WORD_W+:BGN_POST_WORD_W] = {
        vnu_out_floor[post_lane*BGN_POST_W+:BGN_POST_W],
        vnu_out_post[post_lane*BGN_POST_MSG_W+:BGN_POST_MSG_W]
      };
    end
  endgenerate

  assign mem_wr_en       = w_valid;
  assign mem_c2v_wr_en   = w_valid;
  assign mem_c2v_wr_data = vnu_out_c2v;

  assign stamp_valid     = w_valid;
  assign stamp_col       = side_s3_q[CTX_COL_LSB+:6];
  assign stamp_group     = side_s3_q[CTX_GROUP_LSB+:4];
  assign stamp_layer     = side_s3_q[CTX_LAYER_LSB+:3];

  assign wb_upd_valid    = w_valid;
  assign wb_upd_col      = side_s3_q[CTX_COL_LSB+:6];
  assign wb_upd_base     = side_s3_q[CTX_BASE_LSB+:8];
  assign wb_upd_desc     = w_desc_q;
  assign wb_upd_mask     = w_mask_q;
  assign wb_upd_old      = side_s3_q[CTX_OLD_LSB+:96];
  assign wb_upd_new      = vnu_out_dec;
  assign wb_upd_last     = side_s3_q[CTX_END_BIT];
  assign wb_upd_layer    = side_s3_q[CTX_LAYER_LSB+:6];
  assign wb_upd_live     = side_s3_q[CTX_LIVE_LSB+:5];

  assign wb_busy         = cr_valid_q || side_valid_s1_q || side_valid_s2_q || vnu_out_valid;

endmodule
