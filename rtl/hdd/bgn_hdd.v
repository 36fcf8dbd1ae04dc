// Hard-decision fast-path decoder, one block column a cycle.
`include "bgn_size.vh"

module bgn_hdd (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             cmd_hdd_valid,
    output wire                             hdd_cmd_ready,
    input  wire [      `BGN_SIZE_JOB_W-1:0] cmd_hdd_job,
    input  wire                             cmd_hdd_erased,
    input  wire [     `BGN_SIZE_ITER_W-1:0] reg_hdd_max_iter,
    input  wire                             reg_esd,
    input  wire [  `BGN_SIZE_Z_TABLE_W-1:0] reg_code_z,
    input  wire [ `BGN_SIZE_NB_TABLE_W-1:0] reg_code_nb,
    output wire [ `BGN_SIZE_CODE_IDX_W-1:0] hdd_col_code,
    output wire [      `BGN_SIZE_COL_W-1:0] hdd_col_idx,
    input  wire [  `BGN_SIZE_COLDESC_W-1:0] reg_hdd_col_desc,
    output wire                             hdd_pg_rd_en,
    output wire [`BGN_SIZE_PAGE_ADDR_W-1:0] hdd_pg_rd_addr,
    input  wire [   `BGN_SIZE_COL_BITS-1:0] cmd_pg_rd_data,
    output reg                              hdd_pg_free_valid,
    output wire [     `BGN_SIZE_PAGE_W-1:0] hdd_pg_free_idx,
    input  wire [       `BGN_SIZE_TAGS-1:0] cmd_kill_mask,
    input  wire [       `BGN_SIZE_TAGS-1:0] cmd_kill_timeout,
    output wire                             hdd_slot_wr_en,
    output wire                             hdd_slot_wr_slot,
    output wire [      `BGN_SIZE_COL_W-1:0] hdd_slot_wr_col,
    output wire [   `BGN_SIZE_COL_BITS-1:0] hdd_slot_wr_data,
    input  wire [ `BGN_SIZE_FAST_SLOTS-1:0] dma_slot_free,
    output wire [ `BGN_SIZE_FAST_SLOTS-1:0] hdd_slot_claim,
    output wire                             hdd_res_valid,
    input  wire                             dma_res_ready,
    output wire [      `BGN_SIZE_RES_W-1:0] hdd_res_data,
    output wire                             hdd_idle
);

  `undef BGN_DEFS_VH
  `include "bgn_defs.vh"

  localparam integer DEC_W = BGN_COL_BITS;
  localparam integer STATE_W = BGN_COL_BITS + BGN_Z_MAX * BGN_HDD_REL_W;
  localparam integer COL_ADDR_W = BGN_COL_W;
  localparam integer CNT_COL_W = 2 * BGN_Z_MAX;  // 2-bit check counts

  localparam [2:0] FRONT_IDLE = 3'd0;
  localparam [2:0] FRONT_DISPATCH = 3'd1;
  localparam [2:0] FRONT_PASS = 3'd2;
  localparam [2:0] FRONT_HOLD = 3'd3;
  localparam [2:0] FRONT_DONE = 3'd4;

  // JOB CONTEXT
  reg [2:0] front_state_q;
  reg [BGN_TAG_W-1:0] ctx_tag_q;
  reg [BGN_CODE_IDX_W-1:0] ctx_code_q;
  reg [BGN_BUF_ADDR_W-1:0] ctx_addr_q;
  reg [BGN_PAGE_W-1:0] ctx_page_q;
  reg [BGN_PAGE_ADDR_W-1:0] ctx_page_base_q;
  reg ctx_erased_q;
  reg ctx_early_stop_q;
  reg [BGN_ITER_W-1:0] ctx_max_iter_q;
  reg [BGN_Z_W-1:0] ctx_z_q;
  reg [BGN_NB_W-1:0] ctx_nb_q;
  reg [BGN_ITER_W-1:0] iter_q;

  wire job_fire = cmd_hdd_valid && hdd_cmd_ready;
  wire [BGN_TAG_W-1:0] job_tag = cmd_hdd_job[BGN_JOB_TAG_LSB+:BGN_TAG_W];
  wire [BGN_CODE_IDX_W-1:0] job_code = cmd_hdd_job[BGN_JOB_CODE_LSB+:BGN_CODE_IDX_W];
  wire [BGN_PAGE_W-1:0] job_page = cmd_hdd_job[BGN_JOB_PAGE_LSB+:BGN_PAGE_W];

  // Budgets outside 1 to 16 are clamped into that range
  wire [  BGN_ITER_W-1:0] max_iter_clamped =
      (reg_hdd_max_iter == {BGN_ITER_W{1'b0}}) ? {{(BGN_ITER_W - 1) {1'b0}}, 1'b1} :
      (reg_hdd_max_iter > BGN_ITER_MAX[BGN_ITER_W-1:0]) ? BGN_ITER_MAX[BGN_ITER_W-1:0] :
      reg_hdd_max_iter;

  always @(posedge clk) begin
    if (job_fire) begin
      ctx_tag_q        <= job_tag;
      ctx_code_q       <= job_code;
      ctx_addr_q       <= cmd_hdd_job[BGN_JOB_ADDR_LSB+:BGN_BUF_ADDR_W];
      ctx_page_q       <= job_page;
      ctx_page_base_q  <= job_page * BGN_NB_MAX[BGN_PAGE_ADDR_W-1:0];
      ctx_erased_q     <= cmd_hdd_erased;
      ctx_early_stop_q <= !reg_esd;
      ctx_max_iter_q   <= max_iter_clamped;
      ctx_z_q          <= reg_code_z[job_code*BGN_Z_W+:BGN_Z_W];
      ctx_nb_q         <= reg_code_nb[job_code*BGN_NB_W+:BGN_NB_W];
    end
  end

  wire ctx_killed = cmd_kill_mask[ctx_tag_q];
  wire [BGN_CPL_STATUS_W-1:0] kill_status = cmd_kill_timeout[ctx_tag_q] ? BGN_ST_TIMEOUT :
      BGN_ST_ABORTED;

  // PASS ISSUE (S0)
  reg issue_s0;
  reg issue_init_s0;
  reg [COL_ADDR_W-1:0] issue_col_s0;
  wire issue_last_s0 = (issue_col_s0 == ctx_nb_q - 1'b1);
  wire pass_start;
  wire pass_start_init;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_s0      <= 1'b0;
      issue_init_s0 <= 1'b0;
      issue_col_s0  <= {COL_ADDR_W{1'b0}};
    end else if (pass_start) begin
      issue_s0      <= 1'b1;
      issue_init_s0 <= pass_start_init;
      issue_col_s0  <= {COL_ADDR_W{1'b0}};
    end else if (issue_s0) begin
      issue_s0     <= !issue_last_s0;
      issue_col_s0 <= issue_col_s0 + 1'b1;
    end
  end

  assign hdd_col_code = ctx_code_q;
  assign hdd_col_idx  = issue_col_s0;

  // DESCRIPTOR RETURN (S1)
  reg                  valid_s1;
  reg                  init_s1;
  reg                  first_s1;
  reg                  last_s1;
  reg [COL_ADDR_W-1:0] col_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= issue_s0;
    end
  end

  always @(posedge clk) begin
    if (issue_s0) begin
      init_s1  <= issue_init_s0;
      first_s1 <= (issue_col_s0 == {COL_ADDR_W{1'b0}});
      last_s1  <= issue_last_s0;
      col_s1   <= issue_col_s0;
    end
  end

  // COLUMN DATAPATH (S1 TO S4)
  reg  [        DEC_W-1:0] syn0_q;
  reg  [        DEC_W-1:0] syn1_q;
  reg  [    CNT_COL_W-1:0] cnt0_q;
  reg  [    CNT_COL_W-1:0] cnt1_q;
  wire                     valid_s3;
  wire                     init_s3;
  wire [   COL_ADDR_W-1:0] col_s3;
  wire                     valid_s4;
  wire                     init_s4;
  wire                     first_s4;
  wire                     last_s4;
  wire [   COL_ADDR_W-1:0] col_s4;
  wire [BGN_COLDESC_W-1:0] desc_s4;
  wire [      STATE_W-1:0] state_rd_data;
  wire [      STATE_W-1:0] next_s4;
  wire [    BGN_Z_MAX-1:0] flag_s4;

  bgn_hdd_col u_col (
      .clk         (clk),
      .rst_n       (rst_n),
      .col_z       (ctx_z_q),
      .col_syn0    (syn0_q),
      .col_syn1    (syn1_q),
      .col_cnt0    (cnt0_q),
      .col_cnt1    (cnt1_q),
      .col_valid_s1(valid_s1),
      .col_init_s1 (init_s1),
      .col_first_s1(first_s1),
      .col_last_s1 (last_s1),
      .col_idx_s1  (col_s1),
      .col_desc_s1 (reg_hdd_col_desc),
      .col_valid_s3(valid_s3),
      .col_init_s3 (init_s3),
      .col_idx_s3  (col_s3),
      .col_state_s4(state_rd_data),
      .col_page_s4 (cmd_pg_rd_data),
      .col_valid_s4(valid_s4),
      .col_init_s4 (init_s4),
      .col_first_s4(first_s4),
      .col_last_s4 (last_s4),
      .col_idx_s4  (col_s4),
      .col_desc_s4 (desc_s4),
      .col_next_s4 (next_s4),
      .col_flag_s4 (flag_s4)
  );

  // PAGE READ (S2)
  // The initialization pass reads the page where an iteration reads state.
  // The command unit registers the page address ahead of its RAMs, so the
  // request leaves one stage early and the word still arrives at S4.
  reg                  page_rd_s2;
  reg [COL_ADDR_W-1:0] page_col_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_rd_s2 <= 1'b0;
    end else begin
      page_rd_s2 <= valid_s1 && init_s1;
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      page_col_s2 <= col_s1;
    end
  end

  assign hdd_pg_rd_en   = page_rd_s2;
  assign hdd_pg_rd_addr = ctx_page_base_q + {{(BGN_PAGE_ADDR_W - COL_ADDR_W) {1'b0}}, page_col_s2};

  // STATE WRITE (S5)
  reg                  valid_s5;
  reg                  init_s5;
  reg [COL_ADDR_W-1:0] col_s5;
  reg [   STATE_W-1:0] state_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always @(posedge clk) begin
    if (valid_s4) begin
      init_s5  <= init_s4;
      col_s5   <= col_s4;
      state_s5 <= next_s4;
    end
  end

  // STATE AND HARD-PLANE MEMORIES
  // Iterations and the output pass share the state read port. The front
  // holds an iteration back while the output pass sweeps, so they never meet.
  wire                  out_rd_en;
  wire [COL_ADDR_W-1:0] out_rd_col;
  wire                  front_rd_en = valid_s3 && !init_s3;
  wire [     DEC_W-1:0] hard_rd_data;

  bgn_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(BGN_NB_MAX),
      .ADDR_W(COL_ADDR_W),
      .COLLISION_BUFFER(1'b0)
  ) u_state_ram (
      .clk        (clk),
      .ram_wr_en  (valid_s5),
      .ram_wr_addr(col_s5),
      .ram_wr_data(state_s5),
      .ram_rd_en  (front_rd_en || out_rd_en),
      .ram_rd_addr(out_rd_en ? out_rd_col : col_s3),
      .ram_rd_data(state_rd_data)
  );

  bgn_ram_1r1w #(
      .WIDTH(DEC_W),
      .DEPTH(BGN_NB_MAX),
      .ADDR_W(COL_ADDR_W),
      .COLLISION_BUFFER(1'b0)
  ) u_hard_ram (
      .clk        (clk),
      .ram_wr_en  (valid_s5 && init_s5),
      .ram_wr_addr(col_s5),
      .ram_wr_data(state_s5[DEC_W-1:0]),
      .ram_rd_en  (out_rd_en),
      .ram_rd_addr(out_rd_col),
      .ram_rd_data(hard_rd_data)
  );

  // SYNDROME ACCUMULATION
  // New decisions enter the accumulator straight from the update logic and
  // are part of its output ACC_LATENCY cycles later.
  localparam integer ACC_LATENCY = 3;
  wire [DEC_W-1:0] acc_syn0;
  wire [DEC_W-1:0] acc_syn1;
  reg [ACC_LATENCY-1:0] acc_last_q;

  bgn_col_acc #(
      .LANES(BGN_Z_MAX)
  ) u_acc (
      .clk      (clk),
      .rst_n    (rst_n),
      .acc_clear(valid_s4 && first_s4),
      .acc_valid(valid_s4),
      .acc_col  (next_s4[DEC_W-1:0]),
      .acc_desc (desc_s4),
      .acc_z    (ctx_z_q),
      .acc_syn0 (acc_syn0),
      .acc_syn1 (acc_syn1)
  );

  // Check counts for the next pass, aligned with the syndromes
  wire [CNT_COL_W-1:0] acc_cnt0;
  wire [CNT_COL_W-1:0] acc_cnt1;

  bgn_hdd_cnt u_cnt (
      .clk      (clk),
      .rst_n    (rst_n),
      .cnt_clear(valid_s4 && first_s4),
      .cnt_valid(valid_s4),
      .cnt_flags(flag_s4),
      .cnt_desc (desc_s4),
      .cnt_z    (ctx_z_q),
      .cnt_sum0 (acc_cnt0),
      .cnt_sum1 (acc_cnt1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_last_q <= {ACC_LATENCY{1'b0}};
    end else begin
      acc_last_q <= {acc_last_q[ACC_LATENCY-2:0], valid_s4 && last_s4};
    end
  end

  wire pass_done = acc_last_q[ACC_LATENCY-1];
  wire syn_zero = ~|{acc_syn0, acc_syn1};

  always @(posedge clk) begin
    if (pass_done) begin
      syn0_q <= acc_syn0;
      syn1_q <= acc_syn1;
      cnt0_q <= acc_cnt0;
      cnt1_q <= acc_cnt1;
    end
  end

  // STOP RULES
  wire out_idle;
  wire out_slot_wait;
  wire out_reading;
  wire budget_spent = (iter_q == ctx_max_iter_q);
  wire decode_end = ctx_killed || (ctx_early_stop_q && syn_zero) || budget_spent;
  wire decode_ok = !ctx_killed && syn_zero;

  // FRONT CONTROL
  reg done_has_data_q;
  reg [BGN_CPL_STATUS_W-1:0] done_status_q;
  reg [BGN_ITER_W-1:0] done_iter_q;

  wire dispatch_drop = (front_state_q == FRONT_DISPATCH) && (ctx_killed || ctx_erased_q);
  wire dispatch_init = (front_state_q == FRONT_DISPATCH) && !ctx_killed && !ctx_erased_q &&
      !out_slot_wait;
  wire iterate_now = (front_state_q == FRONT_PASS && pass_done && !decode_end && !out_reading) ||
      (front_state_q == FRONT_HOLD && !out_reading);
  wire out_load = (front_state_q == FRONT_DONE) && out_idle;

  assign pass_start      = dispatch_init || iterate_now;
  assign pass_start_init = dispatch_init;
  assign hdd_cmd_ready   = (front_state_q == FRONT_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_state_q <= FRONT_IDLE;
      iter_q        <= {BGN_ITER_W{1'b0}};
    end else begin
      case (front_state_q)
        FRONT_IDLE: begin
          if (job_fire) begin
            front_state_q <= FRONT_DISPATCH;
          end
        end
        FRONT_DISPATCH: begin
          iter_q <= {BGN_ITER_W{1'b0}};
          if (dispatch_drop) begin
            front_state_q <= FRONT_DONE;
          end else if (dispatch_init) begin
            front_state_q <= FRONT_PASS;
          end
        end
        FRONT_PASS: begin
          if (pass_done) begin
            if (decode_end) begin
              front_state_q <= FRONT_DONE;
            end else if (out_reading) begin
              front_state_q <= FRONT_HOLD;
            end else begin
              iter_q <= iter_q + 1'b1;
            end
          end
        end
        FRONT_HOLD: begin
          if (!out_reading) begin
            front_state_q <= FRONT_PASS;
            iter_q        <= iter_q + 1'b1;
          end
        end
        FRONT_DONE: begin
          if (out_idle) begin
            front_state_q <= FRONT_IDLE;
          end
        end
        default: front_state_q <= FRONT_IDLE;
      endcase
    end
  end

  // OUTCOME
  always @(posedge clk) begin
    if (dispatch_drop) begin
      done_has_data_q <= 1'b0;
      done_status_q   <= ctx_killed ? kill_status : BGN_ST_ERASED;
      done_iter_q     <= {BGN_ITER_W{1'b0}};
    end
    if (front_state_q == FRONT_PASS && pass_done && decode_end) begin
      done_has_data_q <= decode_ok;
      done_status_q   <= ctx_killed ? kill_status : decode_ok ? BGN_ST_OK_FAST : BGN_ST_REREAD;
      done_iter_q     <= ctx_killed ? {BGN_ITER_W{1'b0}} : iter_q;
    end
  end

  // PAGE RELEASE
  // The hard plane is copied into its own memory, so the page is free once
  // the initialization pass has read its last column.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdd_pg_free_valid <= 1'b0;
    end else begin
      hdd_pg_free_valid <= dispatch_drop || (valid_s4 && init_s4 && last_s4);
    end
  end

  assign hdd_pg_free_idx = ctx_page_q;

  // OUTPUT PASS
  wire [BGN_RES_W-1:0] done_res;

  assign done_res[BGN_RES_TAG_LSB+:BGN_TAG_W] = ctx_tag_q;
  assign done_res[BGN_RES_CODE_LSB+:BGN_CODE_IDX_W] = ctx_code_q;
  assign done_res[BGN_RES_ADDR_LSB+:BGN_BUF_ADDR_W] = ctx_addr_q;
  assign done_res[BGN_RES_SLOT_BIT] = 1'b0;
  assign done_res[BGN_RES_DATA_BIT] = done_has_data_q;
  assign done_res[BGN_RES_STAT_LSB+:BGN_CPL_STATUS_W] = done_status_q;
  assign done_res[BGN_RES_ITER_LSB+:BGN_ITER_W] = done_iter_q;
  assign done_res[BGN_RES_F01_LSB+:BGN_FLIP_W] = {BGN_FLIP_W{1'b0}};
  assign done_res[BGN_RES_F10_LSB+:BGN_FLIP_W] = {BGN_FLIP_W{1'b0}};

  bgn_hdd_out u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .out_load        (out_load),
      .out_load_res    (done_res),
      .out_load_nb     (ctx_nb_q),
      .out_idle        (out_idle),
      .out_slot_wait   (out_slot_wait),
      .out_reading     (out_reading),
      .out_rd_en       (out_rd_en),
      .out_rd_col      (out_rd_col),
      .out_dec_o1      (state_rd_data[DEC_W-1:0]),
      .out_hard_o1     (hard_rd_data),
      .dma_slot_free   (dma_slot_free),
      .hdd_slot_claim  (hdd_slot_claim),
      .hdd_slot_wr_en  (hdd_slot_wr_en),
      .hdd_slot_wr_slot(hdd_slot_wr_slot),
      .hdd_slot_wr_col (hdd_slot_wr_col),
      .hdd_slot_wr_data(hdd_slot_wr_data),
      .hdd_res_valid   (hdd_res_valid),
      .dma_res_ready   (dma_res_ready),
      .hdd_res_data    (hdd_res_data)
  );

  assign hdd_idle = (front_state_q == FRONT_IDLE) && out_idle;

endmodule
