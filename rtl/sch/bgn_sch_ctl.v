// Job flow, code context, token and results of the soft engine.
module bgn_sch_ctl (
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
    sch_llr_cfg_load,
    cmd_kill_mask,
    cmd_kill_timeout,
    dma_soft_slot_free,
    sch_soft_slot_claim,
    sch_res_valid,
    dma_sres_ready,
    sch_res_data,
    sch_tok_req,
    tok_gnt,
    sch_idle,
    ssyn_done_valid,
    ssyn_done_zero,
    seq_busy,
    rd_busy,
    wb_busy,
    slot_idle,
    ctl_start,
    ctl_live,
    ctl_cnu_flush,
    ctl_slot_flush,
    ctl_z,
    ctl_groups,
    ctl_start0,
    ctl_start1,
    ctl_degree0,
    ctl_degree1,
    ctl_last_layer,
    ctl_list0,
    ctl_list1,
    ctl_desc,
    ctl_pages,
    ctl_soft,
    ctl_slot,
    ctl_tests_done,
    ctl_stop,
    ctl_stop_layer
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
  output wire sch_llr_cfg_load;
  input wire [BGN_TAGS-1:0] cmd_kill_mask;
  input wire [BGN_TAGS-1:0] cmd_kill_timeout;
  input wire [BGN_SOFT_SLOTS-1:0] dma_soft_slot_free;
  output reg [BGN_SOFT_SLOTS-1:0] sch_soft_slot_claim;
  output wire sch_res_valid;
  input wire dma_sres_ready;
  output wire [BGN_SRES_W-1:0] sch_res_data;
  output wire sch_tok_req;
  input wire tok_gnt;
  output wire sch_idle;
  input wire ssyn_done_valid;
  input wire ssyn_done_zero;
  input wire seq_busy;
  input wire rd_busy;
  input wire wb_busy;
  input wire slot_idle;
  output wire ctl_start;
  output wire ctl_live;
  output reg ctl_cnu_flush;
  output wire ctl_slot_flush;
  output reg [BGN_Z_W-1:0] ctl_z;
  output reg [BGN_GROUP_W-1:0] ctl_groups;
  output reg [BGN_GROUP_W-1:0] ctl_start0;
  output reg [BGN_GROUP_W-1:0] ctl_start1;
  output reg [5:0] ctl_degree0;
  output reg [5:0] ctl_degree1;
  output reg [5:0] ctl_last_layer;
  output reg [BGN_COL_LIST_W-1:0] ctl_list0;
  output reg [BGN_COL_LIST_W-1:0] ctl_list1;
  output reg [BGN_DESC_TABLE_W-1:0] ctl_desc;
  output wire [3*BGN_PAGE_W-1:0] ctl_pages;
  output wire ctl_soft;
  output reg ctl_slot;
  output reg [5:0] ctl_tests_done;
  output reg ctl_stop;
  output reg [5:0] ctl_stop_layer;

  localparam [3:0] CTL_IDLE = 4'd0;
  localparam [3:0] CTL_DISPATCH = 4'd1;
  localparam [3:0] CTL_LOAD = 4'd2;
  localparam [3:0] CTL_CLAIM = 4'd3;
  localparam [3:0] CTL_TOKEN = 4'd4;
  localparam [3:0] CTL_RUN = 4'd5;
  localparam [3:0] CTL_FLUSH = 4'd6;
  localparam [3:0] CTL_DRAIN = 4'd7;
  localparam [3:0] CTL_RESULT = 4'd8;

  // A late syndrome answer of a stopped codeword must not reach the next one
  localparam [4:0] FLUSH_CYCLES = 5'd16;

  // JOB CONTEXT
  reg [3:0] state_q;
  reg [BGN_SJOB_W-1:0] job_q;
  reg esd_q;
  reg [BGN_ITER_W-1:0] max_iter_q;
  reg [BGN_NB_W-1:0] nb_q;
  reg slot_valid_q;
  reg from_page_q;
  reg [BGN_CPL_STATUS_W-1:0] status_q;
  reg [BGN_ITER_W-1:0] iter_q;
  reg tok_req_q;
  reg tok_cancel_q;
  reg [5:0] load_idx_q;
  reg load_cap_q;
  reg [5:0] cap_idx_q;
  reg [4:0] flush_count_q;

  wire [BGN_TAG_W-1:0] job_tag = job_q[BGN_JOB_TAG_LSB+:BGN_TAG_W];
  wire [BGN_JOB_KIND_W-1:0] job_kind = job_q[BGN_JOB_KIND_LSB+:BGN_JOB_KIND_W];
  wire [BGN_CODE_IDX_W-1:0] job_code = job_q[BGN_JOB_CODE_LSB+:BGN_CODE_IDX_W];
  wire killed = cmd_kill_mask[job_tag];
  wire [BGN_CPL_STATUS_W-1:0] kill_status = cmd_kill_timeout[job_tag] ? BGN_ST_TIMEOUT : BGN_ST_ABORTED;
  wire [BGN_CPL_STATUS_W-1:0] fail_status = (job_kind == BGN_KIND_FALLBACK) ? BGN_ST_REREAD :
      BGN_ST_UNCORRECTABLE;

  wire accept = cmd_sch_valid && (state_q == CTL_IDLE);
  wire [BGN_CODE_IDX_W-1:0] in_code = cmd_sch_job[BGN_JOB_CODE_LSB+:BGN_CODE_IDX_W];
  wire [BGN_Z_W-1:0] in_z = reg_code_z[in_code*8+:8];
  wire [BGN_LAYERS*BGN_GROUP_W-1:0] in_start = reg_code_start[in_code*8+:8];

  // Budgets outside 1..16 are clamped rather than trusted
  wire [BGN_ITER_W-1:0] in_iter = (reg_ems_max_iter == 5'd0) ? 5'd1 :
      (reg_ems_max_iter > 5'd16) ? 5'd16 : reg_ems_max_iter;

  // STOP TEST
  wire test_stop = !esd_q && (ctl_tests_done != 6'd0) && ssyn_done_zero;
  wire test_last = (ctl_tests_done == ctl_last_layer);
  wire test_end = ssyn_done_valid && (state_q == CTL_RUN) && (test_stop || test_last);

  wire load_done = load_cap_q && (cap_idx_q == nb_q - 6'd1);
  wire tok_ready = tok_req_q && tok_gnt && !tok_cancel_q;
  wire flush_done = !seq_busy && !rd_busy && !wb_busy && (flush_count_q == 5'd0);
  wire kill_now = killed && (state_q == CTL_LOAD || state_q == CTL_CLAIM || state_q == CTL_TOKEN ||
      state_q == CTL_RUN || state_q == CTL_FLUSH || state_q == CTL_DRAIN);

  // STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CTL_IDLE;
    end else begin
      case (state_q)
        CTL_IDLE: begin
          if (accept) begin
            state_q <= CTL_DISPATCH;
          end
        end
        CTL_DISPATCH: begin
          if (killed || job_q[BGN_SJOB_ERASED_BIT] || (job_q[BGN_SJOB_ZERO_BIT] && !esd_q)) begin
            state_q <= CTL_RESULT;
          end else begin
            state_q <= CTL_LOAD;
          end
        end
        CTL_LOAD: begin
          if (killed) begin
            state_q <= CTL_RESULT;
          end else if (load_done) begin
            state_q <= CTL_CLAIM;
          end
        end
        CTL_CLAIM: begin
          if (killed) begin
            state_q <= CTL_RESULT;
          end else if (dma_soft_slot_free != 2'b00) begin
            state_q <= CTL_TOKEN;
          end
        end
        CTL_TOKEN: begin
          if (killed) begin
            state_q <= CTL_RESULT;
          end else if (tok_ready) begin
            state_q <= CTL_RUN;
          end
        end
        CTL_RUN: begin
          if (killed || test_end) begin
            state_q <= CTL_FLUSH;
          end
        end
        CTL_FLUSH: begin
          if (flush_done) begin
            state_q <= CTL_DRAIN;
          end
        end
        CTL_DRAIN: begin
          if (slot_idle) begin
            state_q <= CTL_RESULT;
          end
        end
        CTL_RESULT: begin
          if (dma_sres_ready) begin
            state_q <= CTL_IDLE;
          end
        end
        default: state_q <= CTL_IDLE;
      endcase
    end
  end

  // DISPATCH AND OUTCOME
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
      from_page_q  <= 1'b0;
      status_q     <= BGN_ST_OK_SOFT;
      iter_q       <= {BGN_ITER_W{1'b0}};
      ctl_slot     <= 1'b0;
    end else begin
      if (accept) begin
        slot_valid_q <= 1'b0;
        from_page_q  <= 1'b1;
        iter_q       <= {BGN_ITER_W{1'b0}};
      end

      if (state_q == CTL_DISPATCH) begin
        if (killed) begin
          status_q <= kill_status;
        end else if (job_q[BGN_SJOB_ERASED_BIT]) begin
          status_q <= BGN_ST_ERASED;
        end else begin
          status_q <= BGN_ST_OK_SOFT;
        end
      end

      if (state_q == CTL_CLAIM && !killed && dma_soft_slot_free != 2'b00) begin
        ctl_slot     <= !dma_soft_slot_free[0];
        slot_valid_q <= 1'b1;
        from_page_q  <= 1'b0;
      end

      if (test_end && !killed) begin
        status_q <= ssyn_done_zero ? BGN_ST_OK_SOFT : fail_status;
        iter_q   <= test_stop ? ctl_tests_done[5:1] + 5'd1 : max_iter_q;
      end

      if (kill_now) begin
        status_q <= kill_status;
        iter_q   <= {BGN_ITER_W{1'b0}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_soft_slot_claim <= 2'b00;
    end else if (state_q == CTL_CLAIM && !killed) begin
      sch_soft_slot_claim <= dma_soft_slot_free[0] ? 2'b01 : {dma_soft_slot_free[1], 1'b0};
    end else begin
      sch_soft_slot_claim <= 2'b00;
    end
  end

  // JOB SAMPLE AT DISPATCH
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q          <= {BGN_SJOB_W{1'b0}};
      esd_q          <= 1'b0;
      max_iter_q     <= 5'd1;
      nb_q           <= 6'd0;
      ctl_z          <= 8'd0;
      ctl_groups     <= 4'd0;
      ctl_start0     <= 4'd0;
      ctl_start1     <= 4'd0;
      ctl_last_layer <= 6'd0;
    end else if (accept) begin
      job_q          <= cmd_sch_job;
      esd_q          <= reg_esd;
      max_iter_q     <= in_iter;
      nb_q           <= reg_code_nb[in_code*6+:6];
      ctl_z          <= in_z;
      ctl_groups     <= (in_z[3:0] != 4'd0) ? in_z[7:4] + 4'd1 : in_z[7:4];
      ctl_start0     <= in_start[3:0];
      ctl_start1     <= in_start[7:4];
      ctl_last_layer <= {in_iter, 1'b0} - 6'd1;
    end
  end

  // COLUMN DESCRIPTORS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_idx_q  <= 6'd0;
      load_cap_q  <= 1'b0;
      cap_idx_q   <= 6'd0;
      ctl_degree0 <= 6'd0;
      ctl_degree1 <= 6'd0;
    end else begin
      load_cap_q <= (state_q == CTL_LOAD) && !load_done && (load_idx_q < nb_q);
      cap_idx_q  <= load_idx_q;
      if (state_q == CTL_DISPATCH) begin
        load_idx_q  <= 6'd0;
        ctl_degree0 <= 6'd0;
        ctl_degree1 <= 6'd0;
      end else if (state_q == CTL_LOAD && load_idx_q < nb_q) begin
        load_idx_q <= load_idx_q + 6'd1;
      end
      if (load_cap_q) begin
        if (reg_sch_col_desc[BGN_ENTRY_NZ_BIT]) begin
          ctl_degree0 <= ctl_degree0 + 6'd1;
        end
        if (reg_sch_col_desc[BGN_ENTRY_W+BGN_ENTRY_NZ_BIT]) begin
          ctl_degree1 <= ctl_degree1 + 6'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (load_cap_q) begin
      ctl_desc[cap_idx_q*BGN_COLDESC_W+:BGN_COLDESC_W] <= reg_sch_col_desc;
      if (reg_sch_col_desc[BGN_ENTRY_NZ_BIT]) begin
        ctl_list0[ctl_degree0*6+:6] <= cap_idx_q;
      end
      if (reg_sch_col_desc[BGN_ENTRY_W+BGN_ENTRY_NZ_BIT]) begin
        ctl_list1[ctl_degree1*6+:6] <= cap_idx_q;
      end
    end
  end

  assign sch_col_code = job_code;
  assign sch_col_idx  = load_idx_q;

  // DEMAPPER TABLE
  // bgn_reg returns the die table from a register, so the table is copied in the cycle
  // after dispatch. It is still the table as it stood in the dispatch cycle.
  reg llr_cfg_load_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_cfg_load_q <= 1'b0;
    end else begin
      llr_cfg_load_q <= (state_q == CTL_DISPATCH);
    end
  end

  assign sch_llr_die       = job_q[BGN_JOB_DIE_LSB+:BGN_DIE_W];
  assign sch_llr_cfg_load  = llr_cfg_load_q;

  // TOKEN
  // After a kill while waiting, the request stays up until the grant comes and
  // is then dropped unused, so the four-phase handshake is never broken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_req_q    <= 1'b0;
      tok_cancel_q <= 1'b0;
    end else begin
      if (state_q == CTL_TOKEN && !killed && !tok_req_q && !tok_gnt && !tok_cancel_q) begin
        tok_req_q <= 1'b1;
      end
      if (state_q == CTL_TOKEN && killed && tok_req_q) begin
        tok_cancel_q <= 1'b1;
      end
      if (tok_cancel_q && tok_gnt) begin
        tok_req_q    <= 1'b0;
        tok_cancel_q <= 1'b0;
      end
      if (state_q == CTL_DRAIN && slot_idle) begin
        tok_req_q <= 1'b0;
      end
    end
  end

  assign sch_tok_req    = tok_req_q;

  // CODEWORD RUN
  assign ctl_start      = (state_q == CTL_TOKEN) && tok_ready && !killed;
  assign ctl_live       = (state_q == CTL_RUN);
  assign ctl_slot_flush = kill_now || ctl_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_cnu_flush  <= 1'b0;
      flush_count_q  <= 5'd0;
      ctl_tests_done <= 6'd0;
      ctl_stop       <= 1'b0;
      ctl_stop_layer <= 6'd0;
    end else begin
      ctl_cnu_flush <= (state_q == CTL_RUN) && (killed || test_end);
      if (state_q == CTL_RUN) begin
        flush_count_q <= FLUSH_CYCLES;
      end else if (flush_count_q != 5'd0) begin
        flush_count_q <= flush_count_q - 5'd1;
      end
      if (ctl_start) begin
        ctl_tests_done <= 6'd0;
        ctl_stop       <= 1'b0;
      end else if (ssyn_done_valid && state_q == CTL_RUN) begin
        ctl_tests_done <= ctl_tests_done + 6'd1;
        if (test_stop || test_last) begin
          ctl_stop       <= 1'b1;
          ctl_stop_layer <= ctl_tests_done;
        end
      end
    end
  end

  assign ctl_pages = {
    job_q[BGN_SJOB_PAGE_B_LSB+:BGN_PAGE_W],
    job_q[BGN_SJOB_PAGE_A_LSB+:BGN_PAGE_W],
    job_q[BGN_JOB_PAGE_LSB+:BGN_PAGE_W]
  };
  assign ctl_soft = (job_kind == BGN_KIND_SOFT);

  // RESULT
  assign sch_cmd_ready = (state_q == CTL_IDLE);
  assign sch_res_valid = (state_q == CTL_RESULT);
  assign sch_res_data = {
    job_q[BGN_SJOB_PAGE_B_LSB+:BGN_PAGE_W],
    job_q[BGN_SJOB_PAGE_A_LSB+:BGN_PAGE_W],
    job_q[BGN_JOB_PAGE_LSB+:BGN_PAGE_W],
    iter_q,
    status_q,
    job_kind,
    from_page_q,
    ctl_slot && slot_valid_q,
    job_q[BGN_JOB_ADDR_LSB+:BGN_BUF_ADDR_W],
    job_code,
    job_tag
  };

  assign sch_idle = (state_q == CTL_IDLE) && !tok_req_q;

endmodule
