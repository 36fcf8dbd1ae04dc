// Layered EMS scheduler of the soft engine.
module bgn_sch (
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
    sch_pg_rd_en,
    sch_pg_rd_pages,
    sch_pg_rd_col,
    cmd_sch_pg_rd_data,
    cmd_kill_mask,
    cmd_kill_timeout,
    sch_cnu_flush,
    sch_cnu_in_valid,
    sch_cnu_in_first,
    sch_cnu_in_last,
    sch_cnu_in_msg,
    cnu_out_valid,
    cnu_out_first,
    cnu_out_last,
    cnu_out_c2v,
    cnu_out_v2c,
    sch_llr_cfg_load,
    sch_llr_in_valid,
    sch_llr_in_soft,
    sch_llr_in_bits,
    llr_out_valid,
    llr_out_floor,
    llr_out_msg,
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
    sch_idle
);

  `include "bgn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire cmd_sch_valid;
  output wire sch_cmd_ready;
  input wire [BGN_SJOB_W-1:0] cmd_sch_job;
  input wire reg_esd;
  input wire [BGN_ITER_W-1:0] reg_ems_max_iter;
  input wire [BGN_Z_TABLE_W-1:0] reg_code_z;
  input wire [BGN_NB_TABLE_W-1:0] reg_code_nb;
  input wire [BGN_START_TABLE_W-1:0] reg_code_start;
  output wire [BGN_CODE_IDX_W-1:0] sch_col_code;
  output wire [BGN_COL_W-1:0] sch_col_idx;
  input wire [BGN_COLDESC_W-1:0] reg_sch_col_desc;
  output wire [BGN_DIE_W-1:0] sch_llr_die;
  output wire sch_pg_rd_en;
  output wire [3*BGN_PAGE_W-1:0] sch_pg_rd_pages;
  output wire [BGN_COL_W-1:0] sch_pg_rd_col;
  input wire [3*BGN_COL_BITS-1:0] cmd_sch_pg_rd_data;
  input wire [BGN_TAGS-1:0] cmd_kill_mask;
  input wire [BGN_TAGS-1:0] cmd_kill_timeout;
  output wire sch_cnu_flush;
  output wire sch_cnu_in_valid;
  output wire sch_cnu_in_first;
  output wire sch_cnu_in_last;
  output wire [BGN_LANES*BGN_MSG_W-1:0] sch_cnu_in_msg;
  input wire cnu_out_valid;
  input wire cnu_out_first;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire cnu_out_last;  // edges are counted by the context store
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BGN_LANES*BGN_MSG_W-1:0] cnu_out_c2v;
  input wire [BGN_LANES*BGN_MSG_W-1:0] cnu_out_v2c;
  output wire sch_llr_cfg_load;
  output wire sch_llr_in_valid;
  output wire sch_llr_in_soft;
  output wire [3*BGN_ROW_BITS-1:0] sch_llr_in_bits;
  // The demapper runs at a fixed latency beside the read pipeline, and v2c
  // takes the floor of its own message, so these two are not read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire llr_out_valid;
  input wire [BGN_LANES*BGN_COST_W-1:0] llr_out_floor;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BGN_LANES*BGN_MSG_W-1:0] llr_out_msg;
  output wire [BGN_LANES-1:0] sch_slot_wr_en;
  output wire sch_slot_wr_slot;
  output wire [BGN_LANES*BGN_BANK_ADDR_W-1:0] sch_slot_wr_addr;
  output wire [BGN_ROW_BITS-1:0] sch_slot_wr_data;
  input wire [BGN_SOFT_SLOTS-1:0] dma_soft_slot_free;
  output wire [BGN_SOFT_SLOTS-1:0] sch_soft_slot_claim;
  output wire sch_res_valid;
  input wire dma_sres_ready;
  output wire [BGN_SRES_W-1:0] sch_res_data;
  output wire sch_tok_req;
  input wire tok_gnt;
  output wire sch_idle;

  // CONTROL
  wire                        ctl_start;
  wire                        ctl_live;
  wire                        ctl_cnu_flush;
  wire                        ctl_slot_flush;
  wire [         BGN_Z_W-1:0] ctl_z;
  wire [     BGN_GROUP_W-1:0] ctl_groups;
  wire [     BGN_GROUP_W-1:0] ctl_start0;
  wire [     BGN_GROUP_W-1:0] ctl_start1;
  wire [                 5:0] ctl_degree0;
  wire [                 5:0] ctl_degree1;
  wire [                 5:0] ctl_last_layer;
  wire [  BGN_COL_LIST_W-1:0] ctl_list0;
  wire [  BGN_COL_LIST_W-1:0] ctl_list1;
  wire [BGN_DESC_TABLE_W-1:0] ctl_desc;
  wire [    3*BGN_PAGE_W-1:0] ctl_pages;
  wire                        ctl_soft;
  wire                        ctl_slot;
  wire [                 5:0] ctl_tests_done;
  wire                        ctl_stop;
  wire [                 5:0] ctl_stop_layer;
  wire                        ssyn_done_valid;
  wire                        ssyn_done_zero;
  wire                        seq_busy;
  wire                        rd_busy;
  wire                        wb_busy;
  wire                        slot_idle;

  bgn_sch_ctl u_ctl (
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
      .sch_llr_cfg_load   (sch_llr_cfg_load),
      .cmd_kill_mask      (cmd_kill_mask),
      .cmd_kill_timeout   (cmd_kill_timeout),
      .dma_soft_slot_free (dma_soft_slot_free),
      .sch_soft_slot_claim(sch_soft_slot_claim),
      .sch_res_valid      (sch_res_valid),
      .dma_sres_ready     (dma_sres_ready),
      .sch_res_data       (sch_res_data),
      .sch_tok_req        (sch_tok_req),
      .tok_gnt            (tok_gnt),
      .sch_idle           (sch_idle),
      .ssyn_done_valid    (ssyn_done_valid),
      .ssyn_done_zero     (ssyn_done_zero),
      .seq_busy           (seq_busy),
      .rd_busy            (rd_busy),
      .wb_busy            (wb_busy),
      .slot_idle          (slot_idle),
      .ctl_start          (ctl_start),
      .ctl_live           (ctl_live),
      .ctl_cnu_flush      (ctl_cnu_flush),
      .ctl_slot_flush     (ctl_slot_flush),
      .ctl_z              (ctl_z),
      .ctl_groups         (ctl_groups),
      .ctl_start0         (ctl_start0),
      .ctl_start1         (ctl_start1),
      .ctl_degree0        (ctl_degree0),
      .ctl_degree1        (ctl_degree1),
      .ctl_last_layer     (ctl_last_layer),
      .ctl_list0          (ctl_list0),
      .ctl_list1          (ctl_list1),
      .ctl_desc           (ctl_desc),
      .ctl_pages          (ctl_pages),
      .ctl_soft           (ctl_soft),
      .ctl_slot           (ctl_slot),
      .ctl_tests_done     (ctl_tests_done),
      .ctl_stop           (ctl_stop),
      .ctl_stop_layer     (ctl_stop_layer)
  );

  assign sch_cnu_flush = ctl_cnu_flush;

  // GROUP SEQUENCER
  wire                      stamp_valid;
  wire [     BGN_COL_W-1:0] stamp_col;
  wire [   BGN_GROUP_W-1:0] stamp_group;
  wire [               2:0] stamp_layer;
  wire                      iss_valid;
  wire [     BGN_COL_W-1:0] iss_col;
  wire [               7:0] iss_base;
  wire [               4:0] iss_live;
  wire [   BGN_GF_BITS-1:0] iss_coef;
  wire                      iss_first_touch;
  wire                      iss_c2v_zero;
  wire [BGN_C2V_ADDR_W-1:0] iss_c2v_addr;
  wire [               5:0] iss_layer;
  wire [   BGN_GROUP_W-1:0] iss_group;
  wire                      iss_edge_first;
  wire                      iss_edge_last;
  wire                      iss_layer_end;

  bgn_sch_seq u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_start      (ctl_start),
      .seq_enable     (ctl_live || ctl_start),
      .seq_z          (ctl_z),
      .seq_groups     (ctl_groups),
      .seq_start0     (ctl_start0),
      .seq_start1     (ctl_start1),
      .seq_degree0    (ctl_degree0),
      .seq_degree1    (ctl_degree1),
      .seq_last_layer (ctl_last_layer),
      .seq_list0      (ctl_list0),
      .seq_list1      (ctl_list1),
      .seq_desc       (ctl_desc),
      .seq_stamp_valid(stamp_valid),
      .seq_stamp_col  (stamp_col),
      .seq_stamp_group(stamp_group),
      .seq_stamp_layer(stamp_layer),
      .iss_valid      (iss_valid),
      .iss_col        (iss_col),
      .iss_base       (iss_base),
      .iss_live       (iss_live),
      .iss_coef       (iss_coef),
      .iss_first_touch(iss_first_touch),
      .iss_c2v_zero   (iss_c2v_zero),
      .iss_c2v_addr   (iss_c2v_addr),
      .iss_layer      (iss_layer),
      .iss_group      (iss_group),
      .iss_edge_first (iss_edge_first),
      .iss_edge_last  (iss_edge_last),
      .iss_layer_end  (iss_layer_end),
      .seq_busy       (seq_busy)
  );

  // READ PIPELINE
  wire                                mem_rd_pre_valid;
  wire [               BGN_COL_W-1:0] mem_rd_pre_col;
  wire [                         7:0] mem_rd_pre_base;
  wire                                mem_rd_en;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [               BGN_COL_W-1:0] mem_rd_col;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                         7:0] mem_rd_base;
  wire [                         4:0] mem_rd_live;
  wire                                mem_c2v_rd_en;
  wire [          BGN_C2V_ADDR_W-1:0] mem_c2v_rd_addr;
  wire [BGN_LANES*BGN_POST_MSG_W-1:0] mem_rd_post;
  wire [     BGN_LANES*BGN_C2V_W-1:0] mem_rd_c2v;
  wire                                v2c_in_valid;
  wire [BGN_LANES*BGN_POST_MSG_W-1:0] v2c_in_post;
  wire [     BGN_LANES*BGN_C2V_W-1:0] v2c_in_c2v;
  wire                                v2c_in_c2v_zero;
  wire [             BGN_GF_BITS-1:0] v2c_in_coef;
  wire                                v2c_out_valid;
  wire [     BGN_LANES*BGN_MSG_W-1:0] v2c_out_msg;
  wire                                edge_valid;
  wire [               BGN_COL_W-1:0] edge_col;
  wire [                         7:0] edge_base;
  wire [                         4:0] edge_live;
  wire [             BGN_GF_BITS-1:0] edge_coef;
  wire [          BGN_C2V_ADDR_W-1:0] edge_c2v_addr;
  wire [                         5:0] edge_layer;
  wire [             BGN_GROUP_W-1:0] edge_group;
  wire                                edge_last;
  wire                                edge_layer_end;
  wire [            BGN_ROW_BITS-1:0] edge_old_dec;

  bgn_sch_rd u_rd (
      .clk               (clk),
      .rst_n             (rst_n),
      .rd_live           (ctl_live),
      .rd_z              (ctl_z),
      .rd_pages          (ctl_pages),
      .rd_soft           (ctl_soft),
      .iss_valid         (iss_valid),
      .iss_col           (iss_col),
      .iss_base          (iss_base),
      .iss_live          (iss_live),
      .iss_coef          (iss_coef),
      .iss_first_touch   (iss_first_touch),
      .iss_c2v_zero      (iss_c2v_zero),
      .iss_c2v_addr      (iss_c2v_addr),
      .iss_layer         (iss_layer),
      .iss_group         (iss_group),
      .iss_edge_first    (iss_edge_first),
      .iss_edge_last     (iss_edge_last),
      .iss_layer_end     (iss_layer_end),
      .sch_pg_rd_en      (sch_pg_rd_en),
      .sch_pg_rd_pages   (sch_pg_rd_pages),
      .sch_pg_rd_col     (sch_pg_rd_col),
      .cmd_sch_pg_rd_data(cmd_sch_pg_rd_data),
      .sch_llr_in_valid  (sch_llr_in_valid),
      .sch_llr_in_soft   (sch_llr_in_soft),
      .sch_llr_in_bits   (sch_llr_in_bits),
      .llr_out_msg       (llr_out_msg),
      .mem_rd_pre_valid  (mem_rd_pre_valid),
      .mem_rd_pre_col    (mem_rd_pre_col),
      .mem_rd_pre_base   (mem_rd_pre_base),
      .mem_rd_en         (mem_rd_en),
      .mem_rd_col        (mem_rd_col),
      .mem_rd_base       (mem_rd_base),
      .mem_rd_live       (mem_rd_live),
      .mem_c2v_rd_en     (mem_c2v_rd_en),
      .mem_c2v_rd_addr   (mem_c2v_rd_addr),
      .mem_rd_post       (mem_rd_post),
      .mem_rd_c2v        (mem_rd_c2v),
      .v2c_in_valid      (v2c_in_valid),
      .v2c_in_post       (v2c_in_post),
      .v2c_in_c2v        (v2c_in_c2v),
      .v2c_in_c2v_zero   (v2c_in_c2v_zero),
      .v2c_in_coef       (v2c_in_coef),
      .v2c_out_valid     (v2c_out_valid),
      .v2c_out_msg       (v2c_out_msg),
      .sch_cnu_in_valid  (sch_cnu_in_valid),
      .sch_cnu_in_first  (sch_cnu_in_first),
      .sch_cnu_in_last   (sch_cnu_in_last),
      .sch_cnu_in_msg    (sch_cnu_in_msg),
      .edge_valid        (edge_valid),
      .edge_col          (edge_col),
      .edge_base         (edge_base),
      .edge_live         (edge_live),
      .edge_coef         (edge_coef),
      .edge_c2v_addr     (edge_c2v_addr),
      .edge_layer        (edge_layer),
      .edge_group        (edge_group),
      .edge_last         (edge_last),
      .edge_layer_end    (edge_layer_end),
      .edge_old_dec      (edge_old_dec),
      .rd_busy           (rd_busy)
  );

  bgn_sch_v2c u_v2c (
      .clk            (clk),
      .rst_n          (rst_n),
      .v2c_in_valid   (v2c_in_valid),
      .v2c_in_post    (v2c_in_post),
      .v2c_in_c2v     (v2c_in_c2v),
      .v2c_in_c2v_zero(v2c_in_c2v_zero),
      .v2c_in_coef    (v2c_in_coef),
      .v2c_out_valid  (v2c_out_valid),
      .v2c_out_msg    (v2c_out_msg)
  );

  // MEMORIES
  wire                                 mem_wr_pre_valid;
  wire [                BGN_COL_W-1:0] mem_wr_pre_col;
  wire [                          7:0] mem_wr_pre_base;
  wire [                          4:0] mem_wr_pre_live;
  wire [           BGN_C2V_ADDR_W-1:0] mem_c2v_wr_pre_addr;
  wire                                 mem_wr_en;
  wire [BGN_LANES*BGN_POST_WORD_W-1:0] mem_wr_post;
  wire                                 mem_c2v_wr_en;
  wire [      BGN_LANES*BGN_C2V_W-1:0] mem_c2v_wr_data;

  bgn_sch_mem u_mem (
      .clk                (clk),
      .rst_n              (rst_n),
      .mem_z              (ctl_z),
      .mem_rd_pre_valid   (mem_rd_pre_valid),
      .mem_rd_pre_col     (mem_rd_pre_col),
      .mem_rd_pre_base    (mem_rd_pre_base),
      .mem_rd_en          (mem_rd_en),
      .mem_rd_base        (mem_rd_base),
      .mem_rd_live        (mem_rd_live),
      .mem_c2v_rd_en      (mem_c2v_rd_en),
      .mem_c2v_rd_addr    (mem_c2v_rd_addr),
      .mem_rd_post        (mem_rd_post),
      .mem_rd_c2v         (mem_rd_c2v),
      .mem_wr_pre_valid   (mem_wr_pre_valid),
      .mem_wr_pre_col     (mem_wr_pre_col),
      .mem_wr_pre_base    (mem_wr_pre_base),
      .mem_wr_pre_live    (mem_wr_pre_live),
      .mem_c2v_wr_pre_addr(mem_c2v_wr_pre_addr),
      .mem_wr_en          (mem_wr_en),
      .mem_wr_post        (mem_wr_post),
      .mem_c2v_wr_en      (mem_c2v_wr_en),
      .mem_c2v_wr_data    (mem_c2v_wr_data)
  );

  // WRITE-BACK
  wire                                vnu_in_valid;
  wire [     BGN_LANES*BGN_MSG_W-1:0] vnu_in_c2v;
  wire [     BGN_LANES*BGN_MSG_W-1:0] vnu_in_v2c;
  wire [             BGN_GF_BITS-1:0] vnu_in_coef;
  wire                                vnu_out_valid;
  wire [     BGN_LANES*BGN_C2V_W-1:0] vnu_out_c2v;
  wire [BGN_LANES*BGN_POST_MSG_W-1:0] vnu_out_post;
  wire [    BGN_LANES*BGN_POST_W-1:0] vnu_out_floor;
  wire [            BGN_ROW_BITS-1:0] vnu_out_dec;
  wire                                wb_upd_valid;
  wire [               BGN_COL_W-1:0] wb_upd_col;
  wire [                         7:0] wb_upd_base;
  wire [           BGN_COLDESC_W-1:0] wb_upd_desc;
  wire [               BGN_LANES-1:0] wb_upd_mask;
  wire [            BGN_ROW_BITS-1:0] wb_upd_old;
  wire [            BGN_ROW_BITS-1:0] wb_upd_new;
  wire                                wb_upd_last;
  wire [                         5:0] wb_upd_layer;
  wire [                         4:0] wb_upd_live;

  bgn_sch_wb u_wb (
      .clk                (clk),
      .rst_n              (rst_n),
      .wb_live            (ctl_live),
      .edge_valid         (edge_valid),
      .edge_col           (edge_col),
      .edge_base          (edge_base),
      .edge_live          (edge_live),
      .edge_coef          (edge_coef),
      .edge_c2v_addr      (edge_c2v_addr),
      .edge_layer         (edge_layer),
      .edge_group         (edge_group),
      .edge_last          (edge_last),
      .edge_layer_end     (edge_layer_end),
      .edge_old_dec       (edge_old_dec),
      .cnu_out_valid      (cnu_out_valid),
      .cnu_out_first      (cnu_out_first),
      .cnu_out_c2v        (cnu_out_c2v),
      .cnu_out_v2c        (cnu_out_v2c),
      .vnu_in_valid       (vnu_in_valid),
      .vnu_in_c2v         (vnu_in_c2v),
      .vnu_in_v2c         (vnu_in_v2c),
      .vnu_in_coef        (vnu_in_coef),
      .vnu_out_valid      (vnu_out_valid),
      .vnu_out_c2v        (vnu_out_c2v),
      .vnu_out_post       (vnu_out_post),
      .vnu_out_floor      (vnu_out_floor),
      .vnu_out_dec        (vnu_out_dec),
      .wb_desc            (ctl_desc),
      .mem_wr_pre_valid   (mem_wr_pre_valid),
      .mem_wr_pre_col     (mem_wr_pre_col),
      .mem_wr_pre_base    (mem_wr_pre_base),
      .mem_wr_pre_live    (mem_wr_pre_live),
      .mem_c2v_wr_pre_addr(mem_c2v_wr_pre_addr),
      .mem_wr_en          (mem_wr_en),
      .mem_wr_post        (mem_wr_post),
      .mem_c2v_wr_en      (mem_c2v_wr_en),
      .mem_c2v_wr_data    (mem_c2v_wr_data),
      .stamp_valid        (stamp_valid),
      .stamp_col          (stamp_col),
      .stamp_group        (stamp_group),
      .stamp_layer        (stamp_layer),
      .wb_upd_valid       (wb_upd_valid),
      .wb_upd_col         (wb_upd_col),
      .wb_upd_base        (wb_upd_base),
      .wb_upd_desc        (wb_upd_desc),
      .wb_upd_mask        (wb_upd_mask),
      .wb_upd_old         (wb_upd_old),
      .wb_upd_new         (wb_upd_new),
      .wb_upd_last        (wb_upd_last),
      .wb_upd_layer       (wb_upd_layer),
      .wb_upd_live        (wb_upd_live),
      .wb_busy            (wb_busy)
  );

  bgn_sch_vnu u_vnu (
      .clk          (clk),
      .rst_n        (rst_n),
      .vnu_in_valid (vnu_in_valid),
      .vnu_in_c2v   (vnu_in_c2v),
      .vnu_in_v2c   (vnu_in_v2c),
      .vnu_in_coef  (vnu_in_coef),
      .vnu_out_valid(vnu_out_valid),
      .vnu_out_c2v  (vnu_out_c2v),
      .vnu_out_post (vnu_out_post),
      .vnu_out_floor(vnu_out_floor),
      .vnu_out_dec  (vnu_out_dec)
  );

  // SYNDROMES
  bgn_sch_syn u_syn (
      .clk            (clk),
      .rst_n          (rst_n),
      .ssyn_clear     (ctl_start),
      .ssyn_z         (ctl_z),
      .ssyn_upd_valid (wb_upd_valid),
      .ssyn_upd_desc  (wb_upd_desc),
      .ssyn_upd_base  (wb_upd_base),
      .ssyn_upd_mask  (wb_upd_mask),
      .ssyn_upd_old   (wb_upd_old),
      .ssyn_upd_new   (wb_upd_new),
      .ssyn_upd_last  (wb_upd_last),
      .ssyn_done_valid(ssyn_done_valid),
      .ssyn_done_zero (ssyn_done_zero)
  );

  // SLOT WRITES
  /* verilator lint_off UNUSEDSIGNAL */
  wire [5:0] slot_wr_layer;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  bgn_sch_slot u_slot (
      .clk             (clk),
      .rst_n           (rst_n),
      .slot_flush      (ctl_slot_flush),
      .slot_z          (ctl_z),
      .slot_sel        (ctl_slot),
      .slot_tests_done (ctl_tests_done),
      .slot_stop       (ctl_stop),
      .slot_stop_layer (ctl_stop_layer),
      .slot_push       (wb_upd_valid),
      .slot_push_layer (wb_upd_layer),
      .slot_push_col   (wb_upd_col),
      .slot_push_base  (wb_upd_base),
      .slot_push_live  (wb_upd_live),
      .slot_push_dec   (wb_upd_new),
      .sch_slot_wr_en  (sch_slot_wr_en),
      .sch_slot_wr_slot(sch_slot_wr_slot),
      .sch_slot_wr_addr(sch_slot_wr_addr),
      .sch_slot_wr_data(sch_slot_wr_data),
      .slot_wr_layer   (slot_wr_layer),
      .slot_idle       (slot_idle)
  );

endmodule
