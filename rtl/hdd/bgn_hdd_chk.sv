// Handshake, ordering and memory-sharing assertions of the fast-path decoder.
`include "bgn_size.vh"

module bgn_hdd_chk (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            cmd_hdd_valid,
    input wire                            hdd_cmd_ready,
    input wire [     `BGN_SIZE_JOB_W-1:0] cmd_hdd_job,
    input wire                            cmd_hdd_erased,
    input wire                            hdd_pg_free_valid,
    input wire                            hdd_slot_wr_en,
    input wire [     `BGN_SIZE_COL_W-1:0] hdd_slot_wr_col,
    input wire                            hdd_slot_wr_slot,
    input wire [`BGN_SIZE_FAST_SLOTS-1:0] dma_slot_free,
    input wire [`BGN_SIZE_FAST_SLOTS-1:0] hdd_slot_claim,
    input wire                            hdd_res_valid,
    input wire                            dma_res_ready,
    input wire [     `BGN_SIZE_RES_W-1:0] hdd_res_data,
    input wire                            hdd_idle,
    input wire                            front_rd_en,
    input wire                            out_rd_en,
    input wire [     `BGN_SIZE_COL_W-1:0] out_rd_col,
    input wire                            out_load,
    input wire                            done_has_data_q,
    input wire [      `BGN_SIZE_NB_W-1:0] ctx_nb_q,
    input wire                            valid_s5,
    input wire [     `BGN_SIZE_COL_W-1:0] col_s5,
    input wire                            out_slot_wait,
    input wire                            pass_start,
    input wire                            pass_start_init,
    input wire [   2*`BGN_SIZE_Z_MAX-1:0] acc_cnt0,
    input wire [   2*`BGN_SIZE_Z_MAX-1:0] acc_cnt1
);

  localparam integer NB_MAX = 36;
  localparam integer Z_MAX = `BGN_SIZE_Z_MAX;
  localparam integer RES_SLOT_BIT = 43;
  localparam integer RES_DATA_BIT = 44;
  localparam integer RES_STAT_LSB = 45;
  localparam integer RES_ITER_LSB = 49;
  localparam integer RES_F01_LSB = 54;
  localparam [3:0] ST_OK_FAST = 4'd0;
  localparam [3:0] ST_ERASED = 4'd3;
  localparam [3:0] ST_REREAD = 4'd4;
  localparam [3:0] ST_ABORTED = 4'd6;
  localparam [3:0] ST_TIMEOUT = 4'd7;

  // HANDSHAKES
  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {hdd_cmd_ready, hdd_res_valid, hdd_slot_wr_en, hdd_slot_claim, hdd_pg_free_valid, hdd_idle}
  ));

  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_hdd_valid && !hdd_cmd_ready |=> cmd_hdd_valid && $stable(
      {cmd_hdd_job, cmd_hdd_erased}
  ));

  a_res_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdd_res_valid && !dma_res_ready |=> hdd_res_valid && $stable(
      hdd_res_data
  ));

  a_res_known :
  assert property (@(posedge clk) disable iff (!rst_n) hdd_res_valid |-> !$isunknown(hdd_res_data));

  // RESULT WORD
  wire [`BGN_SIZE_CPL_STATUS_W-1:0] res_status = hdd_res_data[RES_STAT_LSB+:4];
  wire [`BGN_SIZE_ITER_W-1:0] res_iter = hdd_res_data[RES_ITER_LSB+:5];

  a_res_iter_range :
  assert property (@(posedge clk) disable iff (!rst_n) hdd_res_valid |-> res_iter <= 5'd16);

  a_res_data_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdd_res_valid && hdd_res_data[RES_DATA_BIT] |-> res_status == ST_OK_FAST);

  a_res_nodata_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdd_res_valid && !hdd_res_data[RES_DATA_BIT] |->
      res_status inside {ST_ERASED, ST_REREAD, ST_ABORTED, ST_TIMEOUT});

  a_res_nodata_flips :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdd_res_valid && !hdd_res_data[RES_DATA_BIT] |->
      hdd_res_data[RES_F01_LSB+:32] == 32'd0 && !hdd_res_data[RES_SLOT_BIT]);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdd_idle |-> !hdd_res_valid && !hdd_slot_wr_en && !front_rd_en && !out_rd_en);

  // SLOTS
  a_claim_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hdd_slot_claim));

  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) hdd_slot_claim[0] |-> $past(
      dma_slot_free[0]
  ));

  a_claim_free1 :
  assert property (@(posedge clk) disable iff (!rst_n) hdd_slot_claim[1] |-> $past(
      dma_slot_free[1]
  ));

  // A slot is written only while the output path holds it for this unit
  a_slot_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdd_slot_wr_en |-> !dma_slot_free[hdd_slot_wr_slot]);

  a_slot_write_data_col :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdd_slot_wr_en |-> hdd_slot_wr_col < 6'(NB_MAX - 2));

  // STATE MEMORY SHARING
  a_state_read_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(front_rd_en && out_rd_en));

  a_init_after_slot :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start_init |-> !out_slot_wait);

  // Columns still owed to the output pass must not be overwritten
  logic [NB_MAX-1:0] owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      if (out_load && done_has_data_q) begin
        owed_q <= (NB_MAX'(1) << ctx_nb_q) - 1'b1;
      end
      if (out_rd_en) begin
        owed_q[out_rd_col] <= 1'b0;
      end
    end
  end

  a_owed_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s5 |-> !owed_q[col_s5]);

  a_pass_after_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_start && !pass_start_init |-> !out_rd_en && !out_slot_wait);

  // CHECK COUNTS
  // Counts saturate at 2, so the code 3 never appears
  logic count_over;

  always_comb begin
    count_over = 1'b0;
    for (int row = 0; row < Z_MAX; row++) begin
      count_over |= (acc_cnt0[2*row+:2] == 2'd3) || (acc_cnt1[2*row+:2] == 2'd3);
    end
  end

  a_count_saturates :
  assert property (@(posedge clk) disable iff (!rst_n) !count_over);

  // JOB ACCOUNTING
  // Every dequeued job frees its page once and leaves one result
  int jobs_in_q;
  int pages_out_q;
  int results_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_in_q     <= 0;
      pages_out_q   <= 0;
      results_out_q <= 0;
    end else begin
      jobs_in_q     <= jobs_in_q + int'(cmd_hdd_valid && hdd_cmd_ready);
      pages_out_q   <= pages_out_q + int'(hdd_pg_free_valid);
      results_out_q <= results_out_q + int'(hdd_res_valid && dma_res_ready);
    end
  end

  a_pages_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      pages_out_q <= jobs_in_q && jobs_in_q - pages_out_q <= 2);

  a_results_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      results_out_q <= jobs_in_q && jobs_in_q - results_out_q <= 2);

  a_idle_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdd_idle |-> jobs_in_q == results_out_q && jobs_in_q == pages_out_q);

endmodule

bind bgn_hdd bgn_hdd_chk u_bgn_hdd_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cmd_hdd_valid    (cmd_hdd_valid),
    .hdd_cmd_ready    (hdd_cmd_ready),
    .cmd_hdd_job      (cmd_hdd_job),
    .cmd_hdd_erased   (cmd_hdd_erased),
    .hdd_pg_free_valid(hdd_pg_free_valid),
    .hdd_slot_wr_en   (hdd_slot_wr_en),
    .hdd_slot_wr_col  (hdd_slot_wr_col),
    .hdd_slot_wr_slot (hdd_slot_wr_slot),
    .dma_slot_free    (dma_slot_free),
    .hdd_slot_claim   (hdd_slot_claim),
    .hdd_res_valid    (hdd_res_valid),
    .dma_res_ready    (dma_res_ready),
    .hdd_res_data     (hdd_res_data),
    .hdd_idle         (hdd_idle),
    .front_rd_en      (front_rd_en),
    .out_rd_en        (out_rd_en),
    .out_rd_col       (out_rd_col),
    .out_load         (out_load),
    .done_has_data_q  (done_has_data_q),
    .ctx_nb_q         (ctx_nb_q),
    .valid_s5         (valid_s5),
    .col_s5           (col_s5),
    .out_slot_wait    (out_slot_wait),
    .pass_start       (pass_start),
    .pass_start_init  (pass_start_init),
    .acc_cnt0         (acc_cnt0),
    .acc_cnt1         (acc_cnt1)
);
