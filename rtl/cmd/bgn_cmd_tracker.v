// Tag tracker with abort marking and the cycle-limit sweeper.
`include "bgn_size.vh"

module bgn_cmd_tracker (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               prs_alloc_valid,
    input  wire [        `BGN_SIZE_TAG_W-1:0] prs_alloc_tag,
    input  wire [   `BGN_SIZE_CODE_IDX_W-1:0] prs_alloc_code,
    input  wire                               prs_abort_valid,
    input  wire [        `BGN_SIZE_TAG_W-1:0] prs_abort_tag,
    input  wire                               reg_abort_valid,
    input  wire [        `BGN_SIZE_TAG_W-1:0] reg_abort_tag,
    input  wire [`BGN_SIZE_CYCLE_LIMIT_W-1:0] reg_cycle_limit,
    input  wire                               prs_cpl_commit,
    input  wire [        `BGN_SIZE_TAG_W-1:0] prs_cpl_commit_tag,
    input  wire                               dma_cpl_valid,
    input  wire                               cpq_dma_commit,
    input  wire [        `BGN_SIZE_TAG_W-1:0] cpq_dma_commit_tag,
    input  wire                               enc_cpl_valid,
    input  wire                               cpq_enc_commit,
    input  wire [        `BGN_SIZE_TAG_W-1:0] cpq_enc_commit_tag,
    input  wire [ `BGN_SIZE_CPL_STATUS_W-1:0] cpq_enc_commit_status,
    input  wire                               cpq_free_valid,
    input  wire [        `BGN_SIZE_TAG_W-1:0] cpq_free_tag,
    output wire [         `BGN_SIZE_TAGS-1:0] trk_active,
    output wire [         `BGN_SIZE_TAGS-1:0] trk_kill_mask,
    output wire [         `BGN_SIZE_TAGS-1:0] trk_kill_timeout,
    output wire [        `BGN_SIZE_CODES-1:0] trk_code_busy,
    output wire [          `BGN_SIZE_TAG_W:0] trk_active_count,
    output wire [  `BGN_SIZE_ABORT_IGN_W-1:0] trk_ignored_aborts
);

  `include "bgn_defs.vh"

  localparam integer TIME_W = 33;  // one bit above the limit, so the elapsed sign never wraps
  localparam integer DEADLINE_W = TIME_W + 1;  // {limited, deadline}

  // TAG STATE
  reg [BGN_TAGS-1:0] trk_active_q;
  reg [BGN_TAGS-1:0] trk_queued_q;  // completion committed, waiting on the port
  reg [BGN_TAGS-1:0] trk_killed_q;
  reg [BGN_TAGS-1:0] trk_timeout_q;
  reg [BGN_CODE_IDX_W-1:0] trk_code_q[0:BGN_TAGS-1];

  // SWEEPER
  reg [TIME_W-1:0] trk_now_q;
  reg [BGN_TAG_W-1:0] trk_sweep_tag_q;
  reg trk_sweep_valid_s1;
  reg [BGN_TAG_W-1:0] trk_sweep_tag_s1;
  wire [DEADLINE_W-1:0] trk_deadline_s1;
  wire [TIME_W-1:0] trk_elapsed_s1;
  wire trk_expire_s1;

  // ABORT COUNTING
  reg [BGN_ABORT_IGN_W-1:0] trk_ignored_q;
  wire trk_prs_hit;
  wire trk_reg_hit;
  wire trk_enc_lost;

  integer tag_index;

  // ONE-HOT EVENTS
  // Completions are committed by the parser, the output path and the encoder
  wire [BGN_TAGS-1:0] trk_commit = ({{(BGN_TAGS - 1) {1'b0}}, prs_cpl_commit} << prs_cpl_commit_tag)
      | ({{(BGN_TAGS - 1) {1'b0}}, cpq_dma_commit} << cpq_dma_commit_tag)
      | ({{(BGN_TAGS - 1) {1'b0}}, cpq_enc_commit} << cpq_enc_commit_tag);
  // A completion offered by the output path or the encoder cannot change any more,
  // so from then on aborts and timeouts of its tag are ignored as if it were queued.
  wire [BGN_TAGS-1:0] trk_settled = trk_commit
      | ({{(BGN_TAGS - 1) {1'b0}}, dma_cpl_valid} << cpq_dma_commit_tag)
      | ({{(BGN_TAGS - 1) {1'b0}}, enc_cpl_valid} << cpq_enc_commit_tag);
  wire [BGN_TAGS-1:0] trk_free = {{(BGN_TAGS - 1) {1'b0}}, cpq_free_valid} << cpq_free_tag;
  wire [BGN_TAGS-1:0] trk_alloc = {{(BGN_TAGS - 1) {1'b0}}, prs_alloc_valid} << prs_alloc_tag;
  wire [BGN_TAGS-1:0] trk_abort;
  wire [BGN_TAGS-1:0] trk_expire;

  // Aborts hit a tag that is active, not yet killed and whose completion is not yet committed.
  // A completion committed in the same cycle wins over the abort. When the abort header and
  // the APB abort hit one tag in one cycle, the header takes it and the APB abort is ignored.
  assign trk_prs_hit = trk_active_q[prs_abort_tag] && !trk_queued_q[prs_abort_tag]
      && !trk_settled[prs_abort_tag] && !trk_killed_q[prs_abort_tag];
  assign trk_reg_hit = trk_active_q[reg_abort_tag] && !trk_queued_q[reg_abort_tag]
      && !trk_settled[reg_abort_tag] && !trk_killed_q[reg_abort_tag]
      && !(prs_abort_valid && trk_prs_hit && (prs_abort_tag == reg_abort_tag));

  assign trk_abort = ({{(BGN_TAGS - 1) {1'b0}}, prs_abort_valid && trk_prs_hit} << prs_abort_tag)
      | ({{(BGN_TAGS - 1) {1'b0}}, reg_abort_valid && trk_reg_hit} << reg_abort_tag);

  // Deadline is written at acceptance as now + limit. A tag read while it is
  // being allocated returns the old word, so that sweep slot is dropped.
  bgn_ram_1r1w #(
      .WIDTH (DEADLINE_W),
      .DEPTH (BGN_TAGS),
      .ADDR_W(BGN_TAG_W)
  ) u_deadline_ram (
      .clk        (clk),
      .ram_wr_en  (prs_alloc_valid),
      .ram_wr_addr(prs_alloc_tag),
      .ram_wr_data({(reg_cycle_limit != 32'd0), trk_now_q + {1'b0, reg_cycle_limit}}),
      .ram_rd_en  (1'b1),
      .ram_rd_addr(trk_sweep_tag_q),
      .ram_rd_data(trk_deadline_s1)
  );

  assign trk_elapsed_s1 = trk_now_q - trk_deadline_s1[TIME_W-1:0];
  assign trk_expire_s1 = trk_sweep_valid_s1 && trk_deadline_s1[TIME_W]
      && !trk_elapsed_s1[TIME_W-1] && trk_active_q[trk_sweep_tag_s1]
      && !trk_queued_q[trk_sweep_tag_s1] && !trk_killed_q[trk_sweep_tag_s1]
      && !trk_settled[trk_sweep_tag_s1];
  assign trk_expire = {{(BGN_TAGS - 1) {1'b0}}, trk_expire_s1} << trk_sweep_tag_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_now_q          <= {TIME_W{1'b0}};
      trk_sweep_tag_q    <= {BGN_TAG_W{1'b0}};
      trk_sweep_valid_s1 <= 1'b0;
      trk_sweep_tag_s1   <= {BGN_TAG_W{1'b0}};
    end else begin
      trk_now_q          <= trk_now_q + 1'b1;
      trk_sweep_tag_q    <= trk_sweep_tag_q + 1'b1;
      trk_sweep_valid_s1 <= !(prs_alloc_valid && (prs_alloc_tag == trk_sweep_tag_q));
      trk_sweep_tag_s1   <= trk_sweep_tag_q;
    end
  end

  // TAG UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_active_q  <= {BGN_TAGS{1'b0}};
      trk_queued_q  <= {BGN_TAGS{1'b0}};
      trk_killed_q  <= {BGN_TAGS{1'b0}};
      trk_timeout_q <= {BGN_TAGS{1'b0}};
      for (tag_index = 0; tag_index < BGN_TAGS; tag_index = tag_index + 1) begin
        trk_code_q[tag_index] <= 3'd0;
      end
    end else begin
      for (tag_index = 0; tag_index < BGN_TAGS; tag_index = tag_index + 1) begin
        if (trk_free[tag_index]) begin
          trk_active_q[tag_index]  <= 1'b0;
          trk_queued_q[tag_index]  <= 1'b0;
          trk_killed_q[tag_index]  <= 1'b0;
          trk_timeout_q[tag_index] <= 1'b0;
        end else if (trk_alloc[tag_index]) begin
          trk_active_q[tag_index]  <= 1'b1;
          trk_queued_q[tag_index]  <= trk_commit[tag_index];  // header-only error frame
          trk_killed_q[tag_index]  <= 1'b0;
          trk_timeout_q[tag_index] <= 1'b0;
          trk_code_q[tag_index]    <= prs_alloc_code;
        end else begin
          if (trk_commit[tag_index]) begin
            trk_queued_q[tag_index] <= 1'b1;
          end
          if (!trk_killed_q[tag_index]) begin
            if (trk_abort[tag_index]) begin
              trk_killed_q[tag_index] <= 1'b1;
            end else if (trk_expire[tag_index]) begin
              trk_killed_q[tag_index]  <= 1'b1;
              trk_timeout_q[tag_index] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // IGNORED ABORTS
  // The encoder fixes a frame's outcome when its last beat enters the output
  // buffer, before the completion is offered. A kill marked in between does not
  // change the completion, so it is counted as ignored when the completion is committed.
  assign trk_enc_lost = cpq_enc_commit && trk_killed_q[cpq_enc_commit_tag]
      && (cpq_enc_commit_status != BGN_ST_ABORTED) && (cpq_enc_commit_status != BGN_ST_TIMEOUT);

  // An abort header, an APB abort and an encoder commit can each be ignored in the
  // same cycle, so the statistics take the count of the cycle, 0 to 3.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_ignored_q <= {BGN_ABORT_IGN_W{1'b0}};
    end else begin
      trk_ignored_q <= {{(BGN_ABORT_IGN_W - 1) {1'b0}}, prs_abort_valid && !trk_prs_hit}
          + {{(BGN_ABORT_IGN_W - 1) {1'b0}}, reg_abort_valid && !trk_reg_hit}
          + {{(BGN_ABORT_IGN_W - 1) {1'b0}}, trk_enc_lost};
    end
  end

  assign trk_ignored_aborts = trk_ignored_q;

  // SUMMARIES
  reg [BGN_CODES-1:0] trk_code_busy_c;
  reg [BGN_TAG_W:0] trk_active_count_c;

  integer count_index;

  always @(*) begin
    trk_code_busy_c    = 8'd0;
    trk_active_count_c = 6'd0;
    for (count_index = 0; count_index < BGN_TAGS; count_index = count_index + 1) begin
      if (trk_active_q[count_index]) begin
        trk_code_busy_c[trk_code_q[count_index]] = 1'b1;
      end
      trk_active_count_c = trk_active_count_c + {5'd0, trk_active_q[count_index]};
    end
  end

  // A header accepted this cycle already counts for its code
  assign trk_code_busy    = trk_code_busy_c | ({7'd0, prs_alloc_valid} << prs_alloc_code);
  assign trk_active_count = trk_active_count_c;
  assign trk_active       = trk_active_q;
  assign trk_kill_mask    = trk_killed_q;
  assign trk_kill_timeout = trk_timeout_q;

endmodule
