// Scheduler with its check-node lanes and demapper, for the unit testbench.
module tb_sch_top (
    clk,
    rst_n,
    cmd_sch_valid,
    sch_cmd_ready,
    cmd_sch_job,
    reg_esd,
    reg_ems_max_iter,
    reg_code_z,
    reg_code_nb,
    reg_code_start,
    sch_col_code,
    sch_col_idx,
    reg_sch_col_desc,
    sch_llr_die,
    reg_llr_table,
    sch_pg_rd_en,
    sch_pg_rd_pages,
    sch_pg_rd_col,
    cmd_sch_pg_rd_data,
    cmd_kill_mask,
    cmd_kill_timeout,
    sch_slot_wr_en,
    sch_slot_wr_slot,
    sch_slot_wr_addr,
    sch_slot_wr_data,
    dma_soft_slot_free,
    sch_soft_slot_claim,
    sch_res_valid,
    dma_sres_ready,
    sch_res_data,
    sch_tok_req,
    tok_gnt,
    sch_idle,
    tb_cnu_in_valid,
    tb_cnu_flush,
    tb_llr_in_valid,
    tb_llr_cfg_load,
    tb_drain_wait
);

  `include "bgn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire cmd_sch_valid;
  output wire sch_cmd_ready;
  input wire [59:0] cmd_sch_job;
  input wire reg_esd;
  input wire [4:0] reg_ems_max_iter;
  input wire [63:0] reg_code_z;
  input wire [47:0] reg_code_nb;
  input wire [63:0] reg_code_start;
  output wire [2:0] sch_col_code;
  output wire [5:0] sch_col_idx;
  input wire [29:0] reg_sch_col_desc;
  output wire [3:0] sch_llr_die;
  input wire [BGN_LLR_ENTRIES*BGN_LLR_W-1:0] reg_llr_table;
  output wire sch_pg_rd_en;
  output wire [8:0] sch_pg_rd_pages;
  output wire [5:0] sch_pg_rd_col;
  input wire [3*BGN_COL_BITS-1:0] cmd_sch_pg_rd_data;
  input wire [31:0] cmd_kill_mask;
  input wire [31:0] cmd_kill_timeout;
  output wire [15:0] sch_slot_wr_en;
  output wire sch_slot_wr_slot;
  output wire [143:0] sch_slot_wr_addr;
  output wire [95:0] sch_slot_wr_data;
  input wire [1:0] dma_soft_slot_free;
  output wire [1:0] sch_soft_slot_claim;
  output wire sch_res_valid;
  input wire dma_sres_ready;
  output wire [64:0] sch_res_data;
  output wire sch_tok_req;
  input wire tok_gnt;
  output wire sch_idle;
  output wire tb_cnu_in_valid;
  output wire tb_cnu_flush;
  output wire tb_llr_in_valid;
  output wire tb_llr_cfg_load;
  output wire tb_drain_wait;

  // LANE BUSES
  wire                                 sch_cnu_flush;
  wire                                 sch_cnu_in_valid;
  wire                                 sch_cnu_in_first;
  wire                                 sch_cnu_in_last;
  wire [      BGN_LANES*BGN_MSG_W-1:0] sch_cnu_in_msg;
  wire                                 cnu_out_valid;
  wire                                 cnu_out_first;
  wire                                 cnu_out_last;
  wire [      BGN_LANES*BGN_MSG_W-1:0] cnu_out_c2v;
  wire [      BGN_LANES*BGN_MSG_W-1:0] cnu_out_v2c;

  wire                                 sch_llr_cfg_load;
  wire                                 sch_llr_in_valid;
  wire                                 sch_llr_in_soft;
  wire [                        287:0] sch_llr_in_bits;
  wire                                 llr_out_valid;
  wire [      BGN_LANES*BGN_MSG_W-1:0] llr_out_msg;
  wire [     BGN_LANES*BGN_COST_W-1:0] llr_out_floor;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                          7:0] llr_out_user;  // the user field is not used by the scheduler
  /* verilator lint_on UNUSEDSIGNAL */

  assign tb_cnu_in_valid = sch_cnu_in_valid;
  assign tb_cnu_flush    = sch_cnu_flush;
  assign tb_llr_in_valid = sch_llr_in_valid;
  assign tb_llr_cfg_load = sch_llr_cfg_load;

  // The controller waits in its drain state for the slot writer. No port shows
  // it, so the tests that aim at it read the state through the hierarchy.
  localparam [3:0] CTL_DRAIN = 4'd7;

  assign tb_drain_wait = (u_sch.u_ctl.state_q == CTL_DRAIN) && !u_sch.u_ctl.slot_idle;

  // SCHEDULER
  bgn_sch u_sch (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_sch_valid      (cmd_sch_valid),
      .sch_cmd_ready      (sch_cmd_ready),
      .cmd_sch_job        (cmd_sch_job),
      .reg_esd            (reg_esd),
      .reg_ems_max_iter   (reg_ems_max_iter),
      .reg_code_z         (reg_code_z),
      .reg_code_nb        (reg_code_nb),
      .reg_code_start     (reg_code_start),
      .sch_col_code       (sch_col_code),
      .sch_col_idx        (sch_col_idx),
      .reg_sch_col_desc   (reg_sch_col_desc),
      .sch_llr_die        (sch_llr_die),
      .sch_pg_rd_en       (sch_pg_rd_en),
      .sch_pg_rd_pages    (sch_pg_rd_pages),
      .sch_pg_rd_col      (sch_pg_rd_col),
      .cmd_sch_pg_rd_data (cmd_sch_pg_rd_data),
      .cmd_kill_mask      (cmd_kill_mask),
      .cmd_kill_timeout   (cmd_kill_timeout),
      .sch_cnu_flush      (sch_cnu_flush),
      .sch_cnu_in_valid   (sch_cnu_in_valid),
      .sch_cnu_in_first   (sch_cnu_in_first),
      .sch_cnu_in_last    (sch_cnu_in_last),
      .sch_cnu_in_msg     (sch_cnu_in_msg),
      .cnu_out_valid      (cnu_out_valid),
      .cnu_out_first      (cnu_out_first),
      .cnu_out_last       (cnu_out_last),
      .cnu_out_c2v        (cnu_out_c2v),
      .cnu_out_v2c        (cnu_out_v2c),
      .sch_llr_cfg_load   (sch_llr_cfg_load),
      .sch_llr_in_valid   (sch_llr_in_valid),
      .sch_llr_in_soft    (sch_llr_in_soft),
      .sch_llr_in_bits    (sch_llr_in_bits),
      .llr_out_valid      (llr_out_valid),
      .llr_out_msg        (llr_out_msg),
      .llr_out_floor      (llr_out_floor),
      .sch_slot_wr_en     (sch_slot_wr_en),
      .sch_slot_wr_slot   (sch_slot_wr_slot),
      .sch_slot_wr_addr   (sch_slot_wr_addr),
      .sch_slot_wr_data   (sch_slot_wr_data),
      .dma_soft_slot_free (dma_soft_slot_free),
      .sch_soft_slot_claim(sch_soft_slot_claim),
      .sch_res_valid      (sch_res_valid),
      .dma_sres_ready     (dma_sres_ready),
      .sch_res_data       (sch_res_data),
      .sch_tok_req        (sch_tok_req),
      .tok_gnt            (tok_gnt),
      .sch_idle           (sch_idle)
  );

  // CHECK-NODE LANES
  bgn_cnu #(
      .LANES(16)
  ) u_cnu (
      .clk          (clk),
      .rst_n        (rst_n),
      .cnu_flush    (sch_cnu_flush),
      .cnu_in_valid (sch_cnu_in_valid),
      .cnu_in_first (sch_cnu_in_first),
      .cnu_in_last  (sch_cnu_in_last),
      .cnu_in_msg   (sch_cnu_in_msg),
      .cnu_out_valid(cnu_out_valid),
      .cnu_out_first(cnu_out_first),
      .cnu_out_last (cnu_out_last),
      .cnu_out_c2v  (cnu_out_c2v),
      .cnu_out_v2c  (cnu_out_v2c)
  );

  // DEMAPPER
  bgn_llr #(
      .USER_W(8)
  ) u_llr (
      .clk          (clk),
      .rst_n        (rst_n),
      .llr_cfg_load (sch_llr_cfg_load),
      .llr_cfg_table(reg_llr_table),
      .llr_in_valid (sch_llr_in_valid),
      .llr_in_soft  (sch_llr_in_soft),
      .llr_in_bits  (sch_llr_in_bits),
      .llr_in_user  (8'd0),
      .llr_out_valid(llr_out_valid),
      .llr_out_msg  (llr_out_msg),
      .llr_out_floor(llr_out_floor),
      .llr_out_user (llr_out_user)
  );

endmodule
