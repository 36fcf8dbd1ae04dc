// Token, handshake, framing and scoreboard assertions of the scheduler.
`include "bgn_size.vh"

module bgn_sch_chk (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            cmd_sch_valid,
    input wire                            sch_cmd_ready,
    input wire                            sch_res_valid,
    input wire                            dma_sres_ready,
    input wire [    `BGN_SIZE_SRES_W-1:0] sch_res_data,
    input wire                            sch_tok_req,
    input wire                            tok_gnt,
    input wire                            sch_pg_rd_en,
    input wire                            sch_llr_in_valid,
    input wire                            sch_cnu_in_valid,
    input wire                            sch_cnu_in_first,
    input wire                            sch_cnu_in_last,
    input wire [     `BGN_SIZE_LANES-1:0] sch_slot_wr_en,
    input wire [`BGN_SIZE_SOFT_SLOTS-1:0] sch_soft_slot_claim,
    input wire                            mem_rd_en,
    input wire [     `BGN_SIZE_COL_W-1:0] mem_rd_col,
    input wire                            mem_c2v_rd_en,
    input wire                            mem_wr_en,
    input wire [     `BGN_SIZE_COL_W-1:0] mem_wr_col,
    input wire [                     7:0] mem_wr_base,
    input wire [                     4:0] mem_wr_live,
    input wire                            mem_c2v_wr_en,
    input wire                            vnu_in_valid,
    input wire                            vnu_out_valid,
    input wire                            edge_valid,
    input wire                            ctl_live,
    input wire                            ctl_start,
    input wire [       `BGN_SIZE_Z_W-1:0] ctl_z,
    input wire                            ctl_stop,
    input wire [                     5:0] ctl_stop_layer,
    input wire [                     5:0] slot_wr_layer,
    input wire                            iss_valid,
    input wire [     `BGN_SIZE_COL_W-1:0] iss_col,
    input wire [                     7:0] iss_base,
    input wire [                     4:0] iss_live,
    input wire                            iss_first_touch
);

  localparam int NB_MAX = 36;
  localparam int Z_MAX = `BGN_SIZE_Z_MAX;
  localparam int LANES = 16;
  localparam int READ_STAGE = 4;  // issue to posterior read
  localparam int VNU_STAGES = 3;  // write-back sideband delay

  // State is random until the first reset, so checks start after it
  logic reset_seen_q;
  initial reset_seen_q = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen_q <= 1'b1;
  wire checks_off = !rst_n || !reset_seen_q;

  // HANDSHAKES
  a_res_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_res_valid && !dma_sres_ready |=> sch_res_valid && $stable(
      sch_res_data
  ));

  a_ctl_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {
        sch_cmd_ready,
        sch_res_valid,
        sch_tok_req,
        sch_pg_rd_en,
        sch_cnu_in_valid,
        sch_slot_wr_en,
        sch_soft_slot_claim
      }
  ));

  a_claim_one_hot :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(sch_soft_slot_claim));

  // One result for every job taken
  int jobs_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_open <= 0;
    end else begin
      jobs_open <= jobs_open + int'(cmd_sch_valid && sch_cmd_ready) - int'(sch_res_valid && dma_sres_ready);
    end
  end

  a_result_once :
  assert property (@(posedge clk) disable iff (checks_off) sch_res_valid |-> jobs_open == 1);

  a_one_job :
  assert property (@(posedge clk) disable iff (checks_off) jobs_open >= 0 && jobs_open <= 1);

  a_take_when_free :
  assert property (@(posedge clk) disable iff (checks_off) sch_cmd_ready |-> jobs_open == 0);

  // TOKEN
  wire sram_access = sch_pg_rd_en || sch_llr_in_valid || sch_cnu_in_valid || (|sch_slot_wr_en) ||
      mem_rd_en || mem_c2v_rd_en || mem_wr_en || mem_c2v_wr_en || (edge_valid && ctl_live);

  a_token_held :
  assert property (@(posedge clk) disable iff (checks_off) sram_access |-> sch_tok_req && tok_gnt);

  a_token_raise :
  assert property (@(posedge clk) disable iff (checks_off) $rose(sch_tok_req) |-> !$past(tok_gnt));

  a_token_drop :
  assert property (@(posedge clk) disable iff (checks_off) $fell(sch_tok_req) |-> $past(tok_gnt));

  // CNU FRAMING
  logic check_open_q;
  int   check_edges_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_open_q  <= 1'b0;
      check_edges_q <= 0;
    end else if (!ctl_live) begin
      check_open_q  <= 1'b0;
      check_edges_q <= 0;
    end else if (sch_cnu_in_valid) begin
      check_open_q  <= !sch_cnu_in_last;
      check_edges_q <= sch_cnu_in_first ? 1 : check_edges_q + 1;
    end
  end

  a_cnu_first_closed :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_cnu_in_valid && ctl_live |-> sch_cnu_in_first == !check_open_q);

  a_cnu_first_last :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_cnu_in_valid |-> !(sch_cnu_in_first && sch_cnu_in_last));

  a_cnu_degree :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_cnu_in_valid && ctl_live && sch_cnu_in_last |-> check_edges_q >= 1 && check_edges_q < NB_MAX);

  // The write-back registers its write controls one cycle before the VNU output.
  // The first sample after a reset can hold the state from before it, so the
  // check starts once the whole window lies after the reset.
  a_vnu_aligned :
  assert property (@(posedge clk) disable iff (checks_off) $past(
      rst_n, VNU_STAGES
  ) |-> vnu_out_valid == $past(
      vnu_in_valid, VNU_STAGES
  ));

  // STOP TEST
  a_no_slot_write_past_stop :
  assert property (@(posedge clk) disable iff (checks_off)
      (|sch_slot_wr_en) && ctl_stop |-> slot_wr_layer <= ctl_stop_layer);

  // SCOREBOARD
  // Every symbol read must have been written by the read before it. A read
  // marks its symbols pending until their write lands, and a read that finds
  // a symbol still pending has passed a write.
  logic [READ_STAGE-1:0] rd_valid_q;
  logic [`BGN_SIZE_COL_W-1:0] rd_col_q[READ_STAGE];
  logic [7:0] rd_base_q[READ_STAGE];
  logic [4:0] rd_live_q[READ_STAGE];
  logic rd_touch_q[READ_STAGE];
  logic pending_q[NB_MAX][Z_MAX];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= '0;
    end else if (!ctl_live) begin
      rd_valid_q <= '0;
    end else begin
      rd_valid_q <= {rd_valid_q[READ_STAGE-2:0], iss_valid};
    end
  end

  always_ff @(posedge clk) begin
    rd_col_q[0]   <= iss_col;
    rd_base_q[0]  <= iss_base;
    rd_live_q[0]  <= iss_live;
    rd_touch_q[0] <= iss_first_touch;
    for (int stage = 1; stage < READ_STAGE; stage++) begin
      rd_col_q[stage]   <= rd_col_q[stage-1];
      rd_base_q[stage]  <= rd_base_q[stage-1];
      rd_live_q[stage]  <= rd_live_q[stage-1];
      rd_touch_q[stage] <= rd_touch_q[stage-1];
    end
  end

  wire read_now = rd_valid_q[READ_STAGE-1] && ctl_live;
  wire [`BGN_SIZE_COL_W-1:0] read_col = rd_col_q[READ_STAGE-1];
  wire [7:0] read_base = rd_base_q[READ_STAGE-1];
  wire [4:0] read_live = rd_live_q[READ_STAGE-1];
  wire read_touch = rd_touch_q[READ_STAGE-1];

  a_read_aligned :
  assert property (@(posedge clk) disable iff (checks_off)
      mem_rd_en == (read_now && !read_touch) && (!mem_rd_en || mem_rd_col == read_col));

  logic read_hit;

  always_comb begin
    read_hit = 1'b0;
    if (read_now) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane < int'(read_live)) begin
          read_hit |= pending_q[read_col][(int'(read_base)+lane)%int'(ctl_z)];
        end
      end
    end
  end

  a_no_read_past_write :
  assert property (@(posedge clk) disable iff (checks_off) !read_hit);

  always_ff @(posedge clk) begin
    if (!rst_n || ctl_start) begin
      for (int col = 0; col < NB_MAX; col++) begin
        for (int sym = 0; sym < Z_MAX; sym++) begin
          pending_q[col][sym] <= 1'b0;
        end
      end
    end else begin
      if (mem_wr_en) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (lane < int'(mem_wr_live)) begin
            pending_q[mem_wr_col][(int'(mem_wr_base)+lane)%int'(ctl_z)] <= 1'b0;
          end
        end
      end
      if (read_now) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (lane < int'(read_live)) begin
            pending_q[read_col][(int'(read_base)+lane)%int'(ctl_z)] <= 1'b1;
          end
        end
      end
    end
  end

endmodule

bind bgn_sch bgn_sch_chk u_bgn_sch_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .cmd_sch_valid      (cmd_sch_valid),
    .sch_cmd_ready      (sch_cmd_ready),
    .sch_res_valid      (sch_res_valid),
    .dma_sres_ready     (dma_sres_ready),
    .sch_res_data       (sch_res_data),
    .sch_tok_req        (sch_tok_req),
    .tok_gnt            (tok_gnt),
    .sch_pg_rd_en       (sch_pg_rd_en),
    .sch_llr_in_valid   (sch_llr_in_valid),
    .sch_cnu_in_valid   (sch_cnu_in_valid),
    .sch_cnu_in_first   (sch_cnu_in_first),
    .sch_cnu_in_last    (sch_cnu_in_last),
    .sch_slot_wr_en     (sch_slot_wr_en),
    .sch_soft_slot_claim(sch_soft_slot_claim),
    .mem_rd_en          (mem_rd_en),
    .mem_rd_col         (mem_rd_col),
    .mem_c2v_rd_en      (mem_c2v_rd_en),
    .mem_wr_en          (mem_wr_en),
    .mem_wr_col         (wb_upd_col),
    .mem_wr_base        (wb_upd_base),
    .mem_wr_live        (wb_upd_live),
    .mem_c2v_wr_en      (mem_c2v_wr_en),
    .vnu_in_valid       (vnu_in_valid),
    .vnu_out_valid      (vnu_out_valid),
    .edge_valid         (edge_valid),
    .ctl_live           (ctl_live),
    .ctl_start          (ctl_start),
    .ctl_z              (ctl_z),
    .ctl_stop           (ctl_stop),
    .ctl_stop_layer     (ctl_stop_layer),
    .slot_wr_layer      (slot_wr_layer),
    .iss_valid          (iss_valid),
    .iss_col            (iss_col),
    .iss_base           (iss_base),
    .iss_live           (iss_live),
    .iss_first_touch    (iss_first_touch)
);

// The bank checker binds to bgn_sch_mem but shares this file with the scheduler checker
/* verilator lint_off DECLFILENAME */
module bgn_sch_mem_chk (
    input wire                       clk,
    input wire                       rst_n,
    input wire [  `BGN_SIZE_Z_W-1:0] mem_z,
    input wire                       mem_rd_pre_valid,
    input wire [`BGN_SIZE_COL_W-1:0] mem_rd_pre_col,
    input wire [                7:0] mem_rd_pre_base,
    input wire                       mem_rd_en,
    input wire [                7:0] mem_rd_base,
    input wire [                4:0] mem_rd_live,
    input wire                       mem_wr_pre_valid,
    input wire [`BGN_SIZE_COL_W-1:0] mem_wr_pre_col,
    input wire [                7:0] mem_wr_pre_base,
    input wire [                4:0] mem_wr_pre_live,
    input wire                       mem_wr_en
);

  localparam int LANES = 16;

  logic reset_seen_q;
  initial reset_seen_q = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen_q <= 1'b1;
  wire checks_off = !rst_n || !reset_seen_q;

  // WRITE OF THIS CYCLE
  // The banks take their write addresses from the request of the cycle before.
  logic wr_pre_q;
  logic [`BGN_SIZE_COL_W-1:0] wr_col_q;
  logic [7:0] wr_base_q;
  logic [4:0] wr_live_q;

  always_ff @(posedge clk) begin
    wr_pre_q <= mem_wr_pre_valid;
    if (mem_wr_pre_valid) begin
      wr_col_q  <= mem_wr_pre_col;
      wr_base_q <= mem_wr_pre_base;
      wr_live_q <= mem_wr_pre_live;
    end
  end

  a_write_after_request :
  assert property (@(posedge clk) disable iff (checks_off) mem_wr_en |-> wr_pre_q);

  // READ OF THIS CYCLE
  // The banks also take their read addresses from the request of the cycle before.
  logic rd_pre_q;
  logic [`BGN_SIZE_COL_W-1:0] rd_col_q;
  logic [7:0] rd_base_q;

  always_ff @(posedge clk) begin
    rd_pre_q <= mem_rd_pre_valid;
    if (mem_rd_pre_valid) begin
      rd_col_q  <= mem_rd_pre_col;
      rd_base_q <= mem_rd_pre_base;
    end
  end

  a_read_after_request :
  assert property (@(posedge clk) disable iff (checks_off)
    mem_rd_en |-> rd_pre_q && rd_base_q == mem_rd_base);

  // USED READ OF A WORD BEING WRITTEN
  // Every bank word holds one symbol, so a colliding macro read can only reach a
  // live lane if a live read symbol is also a live written symbol of the column.
  // Banks read outside the live lanes (the head words of a wrapping window, the
  // lanes past a partial group) may meet a write, and their data is dropped.
  logic used_collision;

  always_comb begin
    used_collision = 1'b0;
    if (mem_rd_en && mem_wr_en && mem_z != 8'd0 && rd_col_q == wr_col_q) begin
      for (int rd_lane = 0; rd_lane < LANES; rd_lane++) begin
        for (int wr_lane = 0; wr_lane < LANES; wr_lane++) begin
          if (rd_lane < int'(mem_rd_live) && wr_lane < int'(wr_live_q) &&
              (int'(mem_rd_base) + rd_lane) % int'(mem_z) == (int'(wr_base_q) + wr_lane) % int'(mem_z)) begin
            used_collision = 1'b1;
          end
        end
      end
    end
  end

  a_used_read_meets_no_write :
  assert property (@(posedge clk) disable iff (checks_off) !used_collision);

endmodule
/* verilator lint_on DECLFILENAME */

bind bgn_sch_mem bgn_sch_mem_chk u_bgn_sch_mem_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .mem_z           (mem_z),
    .mem_rd_pre_valid(mem_rd_pre_valid),
    .mem_rd_pre_col  (mem_rd_pre_col),
    .mem_rd_pre_base (mem_rd_pre_base),
    .mem_rd_en       (mem_rd_en),
    .mem_rd_base     (mem_rd_base),
    .mem_rd_live     (mem_rd_live),
    .mem_wr_pre_valid(mem_wr_pre_valid),
    .mem_wr_pre_col  (mem_wr_pre_col),
    .mem_wr_pre_base (mem_wr_pre_base),
    .mem_wr_pre_live (mem_wr_pre_live),
    .mem_wr_en       (mem_wr_en)
);
