// Posterior banks and per-lane c2v stores of the soft engine.
module bgn_sch_mem (
    clk,
    rst_n,
    mem_z,
    mem_rd_pre_valid,
    mem_rd_pre_col,
    mem_rd_pre_base,
    mem_rd_en,
    mem_rd_base,
    mem_rd_live,
    mem_c2v_rd_en,
    mem_c2v_rd_addr,
    mem_rd_post,
    mem_rd_c2v,
    mem_wr_pre_valid,
    mem_wr_pre_col,
    mem_wr_pre_base,
    mem_wr_pre_live,
    mem_c2v_wr_pre_addr,
    mem_wr_en,
    mem_wr_post,
    mem_c2v_wr_en,
    mem_c2v_wr_data
);

  `include "bgn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [BGN_Z_W-1:0] mem_z;
  input wire mem_rd_pre_valid;
  input wire [BGN_COL_W-1:0] mem_rd_pre_col;
  input wire [7:0] mem_rd_pre_base;
  input wire mem_rd_en;
  input wire [7:0] mem_rd_base;
  input wire [4:0] mem_rd_live;
  input wire mem_c2v_rd_en;
  input wire [BGN_C2V_ADDR_W-1:0] mem_c2v_rd_addr;
  output reg [BGN_LANES*BGN_POST_MSG_W-1:0] mem_rd_post;
  output wire [BGN_LANES*BGN_C2V_W-1:0] mem_rd_c2v;
  input wire mem_wr_pre_valid;
  input wire [BGN_COL_W-1:0] mem_wr_pre_col;
  input wire [7:0] mem_wr_pre_base;
  input wire [4:0] mem_wr_pre_live;
  input wire [BGN_C2V_ADDR_W-1:0] mem_c2v_wr_pre_addr;
  input wire mem_wr_en;
  input wire [BGN_LANES*BGN_POST_WORD_W-1:0] mem_wr_post;
  input wire mem_c2v_wr_en;
  input wire [BGN_LANES*BGN_C2V_W-1:0] mem_c2v_wr_data;

  // Each bank is split into a head array for row 0 of every column and a body
  // array for the rows above it. A window that wraps at Z hits a bank at most twice,
  // once in row 0 and once in a higher row, so it is read and written in one slot
  localparam integer HEAD_DEPTH = BGN_NB_MAX;
  localparam integer HEAD_ADDR_W = BGN_COL_W;
  localparam integer BODY_ROWS = BGN_GROUP_ROWS - 1;
  localparam integer BODY_DEPTH = BGN_NB_MAX * BODY_ROWS;
  localparam integer BODY_ADDR_W = $clog2(BODY_DEPTH);
  localparam integer ROW_W = 4;  // row of a symbol within its column

  // READ ADDRESSES
  wire [BODY_ADDR_W-1:0] rd_col_body =
      {{(BODY_ADDR_W - BGN_COL_W) {1'b0}}, mem_rd_pre_col} * BODY_ROWS[BODY_ADDR_W-1:0];
  wire [BODY_ADDR_W-1:0] wr_col_body =
      {{(BODY_ADDR_W - BGN_COL_W) {1'b0}}, mem_wr_pre_col} * BODY_ROWS[BODY_ADDR_W-1:0];

  wire [BGN_POST_WORD_W-1:0] head_rd_data[0:BGN_LANES-1];
  wire [BGN_POST_WORD_W-1:0] body_rd_data[0:BGN_LANES-1];
  wire [BGN_POST_WORD_W-1:0] wr_lane_data[0:BGN_LANES-1];
  reg [BGN_LANES-1:0] rd_head_sel_q;
  reg [BGN_LANES-1:0] rd_head_q;
  reg [BGN_LANES-1:0] rd_body_q;
  reg [7:0] rd_base_q;
  wire [8:0] rd_span_pre = {1'b0, mem_z} - {1'b0, mem_rd_pre_base};
  wire rd_wraps = (rd_span_pre < 9'd16);

  // Write controls per bank, registered in the cycle before the write. Every
  // bank keeps its own copy with its own enable, so that no one flop drives
  // the address pins of all sixteen banks. The lane selects stay combinational
  // from one registered base, so that the sixteen data muxes share one rotator.
  reg [BGN_LANES-1:0] wr_head_q;
  reg [BGN_LANES-1:0] wr_body_q;
  reg [BGN_LANES-1:0] wr_wrap_q;
  reg [3:0] wr_base_q;
  wire [3:0] wr_wrap_rot = mem_z[3:0] - wr_base_q;

  always @(posedge clk) begin
    if (mem_wr_pre_valid) begin
      wr_base_q <= mem_wr_pre_base[3:0];
    end
  end

  genvar bank;
  genvar lane;

  generate
    for (lane = 0; lane < BGN_LANES; lane = lane + 1) begin : g_wr_lane
      assign wr_lane_data[lane] = mem_wr_post[lane*BGN_POST_WORD_W+:BGN_POST_WORD_W];
    end
  endgenerate

  // POSTERIOR BANKS
  generate
    for (bank = 0; bank < BGN_LANES; bank = bank + 1) begin : g_bank
      localparam [3:0] BANK = bank;

      // Read controls are formed from the slot one stage ahead and registered,
      // so that the address adders and the wrapper's collision compare are
      // not one path into the macro write port
      wire [3:0] rd_lane = BANK - mem_rd_pre_base[3:0];
      wire [8:0] rd_sym = {1'b0, mem_rd_pre_base} + {5'd0, rd_lane};
      wire rd_in_body = (rd_sym >= 9'd16) && (rd_sym < {1'b0, mem_z});
      wire [BODY_ADDR_W-1:0] rd_body_addr =
          rd_col_body + {{(BODY_ADDR_W - ROW_W) {1'b0}}, rd_sym[7:4]} - 1'b1;

      // A head word is read when the bank's direct symbol is in row 0 or the window wraps
      wire rd_head = mem_rd_pre_valid && (!rd_in_body || rd_wraps);
      wire rd_body = mem_rd_pre_valid && rd_in_body;

      reg [HEAD_ADDR_W-1:0] rd_head_addr_q;
      reg [BODY_ADDR_W-1:0] rd_body_addr_q;

      always @(posedge clk) begin
        if (rd_head) begin
          rd_head_addr_q <= mem_rd_pre_col;
        end
        if (rd_body) begin
          rd_body_addr_q <= rd_body_addr;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_head_q[bank] <= 1'b0;
          rd_body_q[bank] <= 1'b0;
        end else begin
          rd_head_q[bank] <= rd_head;
          rd_body_q[bank] <= rd_body;
        end
      end

      // Direct lane of this bank, and the wrapped lane that takes symbol BANK
      wire [3:0] wr_lane = BANK - mem_wr_pre_base[3:0];
      wire [8:0] wr_sym = {1'b0, mem_wr_pre_base} + {5'd0, wr_lane};
      wire wr_dir_live = ({1'b0, wr_lane} < mem_wr_pre_live) && (wr_sym < {1'b0, mem_z});
      wire [8:0] wr_wrap_lane = {5'd0, BANK} + {1'b0, mem_z} - {1'b0, mem_wr_pre_base};
      wire wr_wrap_live = (wr_wrap_lane < {4'd0, mem_wr_pre_live});
      wire wr_head = mem_wr_pre_valid && (wr_wrap_live || (wr_dir_live && wr_sym < 9'd16));
      wire wr_body = mem_wr_pre_valid && wr_dir_live && (wr_sym >= 9'd16);
      wire [BODY_ADDR_W-1:0] wr_body_addr =
          wr_col_body + {{(BODY_ADDR_W - ROW_W) {1'b0}}, wr_sym[7:4]} - 1'b1;

      reg [HEAD_ADDR_W-1:0] wr_head_addr_q;
      reg [BODY_ADDR_W-1:0] wr_body_addr_q;
      wire [3:0] wr_dir_sel = BANK - wr_base_q;
      wire [3:0] wr_wrap_sel = BANK + wr_wrap_rot;

      always @(posedge clk) begin
        if (wr_head) begin
          wr_head_addr_q <= mem_wr_pre_col;
        end
        if (wr_body) begin
          wr_body_addr_q <= wr_body_addr;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_head_q[bank] <= 1'b0;
          wr_body_q[bank] <= 1'b0;
          wr_wrap_q[bank] <= 1'b0;
        end else begin
          wr_head_q[bank] <= wr_head;
          wr_body_q[bank] <= wr_body;
          wr_wrap_q[bank] <= wr_wrap_live;
        end
      end

      bgn_ram_1r1w #(
          .WIDTH (BGN_POST_WORD_W),
          .DEPTH (HEAD_DEPTH),
          .ADDR_W(HEAD_ADDR_W)
      ) u_head (
          .clk        (clk),
          .ram_wr_en  (mem_wr_en && wr_head_q[bank]),
          .ram_wr_addr(wr_head_addr_q),
          .ram_wr_data(wr_wrap_q[bank] ? wr_lane_data[wr_wrap_sel] : wr_lane_data[wr_dir_sel]),
          .ram_rd_en  (mem_rd_en && rd_head_q[bank]),
          .ram_rd_addr(rd_head_addr_q),
          .ram_rd_data(head_rd_data[bank])
      );

      bgn_ram_1r1w #(
          .WIDTH (BGN_POST_WORD_W),
          .DEPTH (BODY_DEPTH),
          .ADDR_W(BODY_ADDR_W)
      ) u_body (
          .clk        (clk),
          .ram_wr_en  (mem_wr_en && wr_body_q[bank]),
          .ram_wr_addr(wr_body_addr_q),
          .ram_wr_data(wr_lane_data[wr_dir_sel]),
          .ram_rd_en  (mem_rd_en && rd_body_q[bank]),
          .ram_rd_addr(rd_body_addr_q),
          .ram_rd_data(body_rd_data[bank])
      );

      always @(posedge clk) begin
        if (mem_rd_en) begin
          rd_head_sel_q[bank] <= !rd_body_q[bank];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (mem_rd_en) begin
      rd_base_q <= mem_rd_base;
    end
  end

  // BANKS TO LANES
  wire [BGN_POST_MSG_W-1:0] dir_data[0:BGN_LANES-1];
  wire [3:0] rd_wrap_rot = rd_base_q[3:0] - mem_z[3:0];
  wire [8:0] rd_span = {1'b0, mem_z} - {1'b0, rd_base_q};

  generate
    for (bank = 0; bank < BGN_LANES; bank = bank + 1) begin : g_dir
      assign dir_data[bank] = rd_head_sel_q[bank] ?
          head_rd_data[bank][BGN_POST_MSG_W-1:0] : body_rd_data[bank][BGN_POST_MSG_W-1:0];
    end

    for (lane = 0; lane < BGN_LANES; lane = lane + 1) begin : g_rd_lane
      localparam [3:0] LANE = lane;
      wire [3:0] dir_bank = LANE + rd_base_q[3:0];
      wire [3:0] wrap_bank = LANE + rd_wrap_rot;

      always @(posedge clk) begin
        mem_rd_post[lane*BGN_POST_MSG_W+:BGN_POST_MSG_W] <= ({5'd0, LANE} < rd_span) ?
            dir_data[dir_bank] : head_rd_data[wrap_bank][BGN_POST_MSG_W-1:0];
      end
    end
  endgenerate

  // C2V STORES
  // Read and write addresses are registered per lane with the lane's own
  // enable, so that each copy drives one lane's macros only. A lane past the
  // window's live count skips its read, because its message is replaced by
  // the masked one before the CNU
  reg [BGN_LANES-1:0] c2v_rd_en_q;
  reg [BGN_LANES-1:0] c2v_wr_q;

  generate
    for (lane = 0; lane < BGN_LANES; lane = lane + 1) begin : g_c2v
      localparam [4:0] LANE = lane;

      wire c2v_rd = mem_c2v_rd_en && (LANE < mem_rd_live);
      wire c2v_wr = mem_wr_pre_valid && (LANE < mem_wr_pre_live);
      reg [BGN_C2V_ADDR_W-1:0] c2v_rd_addr_q;
      reg [BGN_C2V_ADDR_W-1:0] c2v_wr_addr_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          c2v_rd_en_q[lane] <= 1'b0;
          c2v_wr_q[lane]    <= 1'b0;
        end else begin
          c2v_rd_en_q[lane] <= c2v_rd;
          c2v_wr_q[lane]    <= c2v_wr;
        end
      end

      always @(posedge clk) begin
        if (c2v_rd) begin
          c2v_rd_addr_q <= mem_c2v_rd_addr;
        end
        if (c2v_wr) begin
          c2v_wr_addr_q <= mem_c2v_wr_pre_addr;
        end
      end

      bgn_ram_1r1w #(
          .WIDTH (BGN_C2V_W),
          .DEPTH (BGN_C2V_DEPTH),
          .ADDR_W(BGN_C2V_ADDR_W)
      ) u_c2v (
          .clk        (clk),
          .ram_wr_en  (mem_c2v_wr_en && c2v_wr_q[lane]),
          .ram_wr_addr(c2v_wr_addr_q),
          .ram_wr_data(mem_c2v_wr_data[lane*BGN_C2V_W+:BGN_C2V_W]),
          .ram_rd_en  (c2v_rd_en_q[lane]),
          .ram_rd_addr(c2v_rd_addr_q),
          .ram_rd_data(mem_rd_c2v[lane*BGN_C2V_W+:BGN_C2V_W])
      );
    end
  endgenerate

endmodule
