// Column framing, page answer and CRC framing assertions of the syndrome unit.
`include "bgn_size.vh"

module bgn_syn_chk #(
    parameter int PAGE_LATENCY = 5,
    parameter int CRC_LATENCY  = 2
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            cmd_col_valid,
    input wire                            cmd_col_first,
    input wire                            cmd_col_last,
    input wire [     `BGN_SIZE_COL_W-1:0] cmd_col_idx,
    input wire [    `BGN_SIZE_PAGE_W-1:0] cmd_col_page,
    input wire [`BGN_SIZE_CODE_IDX_W-1:0] cmd_col_code,
    input wire [ `BGN_SIZE_COLDESC_W-1:0] reg_syn_col_desc,
    input wire                            syn_page_valid,
    input wire [    `BGN_SIZE_PAGE_W-1:0] syn_page_idx,
    input wire                            syn_page_zero,
    input wire                            syn_page_erased,
    input wire                            syn_crc_in_valid,
    input wire [   `BGN_SIZE_BYTES_W-1:0] syn_crc_in_bytes,
    input wire                            syn_crc_in_first,
    input wire                            syn_crc_in_last,
    input wire                            syn_crc_done,
    input wire                            syn_crc_ok
);

  localparam int NB_MAX = 36;
  localparam int BEAT_BYTES = 32;

  // COLUMN FRAMING
  logic                            page_open_q;
  logic [     `BGN_SIZE_COL_W-1:0] page_col_q;
  logic [    `BGN_SIZE_PAGE_W-1:0] page_idx_q;
  logic [`BGN_SIZE_CODE_IDX_W-1:0] page_code_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_open_q <= 1'b0;
    end else if (cmd_col_valid) begin
      page_open_q <= !cmd_col_last;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_col_valid) begin
      page_col_q  <= cmd_col_idx;
      page_idx_q  <= cmd_col_page;
      page_code_q <= cmd_col_code;
    end
  end

  a_col_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cmd_col_valid));

  a_col_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_col_valid |-> !$isunknown(
      {cmd_col_first, cmd_col_last, cmd_col_idx, cmd_col_page, cmd_col_code}
  ));

  // The command unit abandons a page whose frame fails or is killed, so a first
  // column may arrive while a page is still open and restarts it
  a_col_continues_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_col_valid && !cmd_col_first |-> page_open_q);

  a_col_first_idx :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_col_valid && cmd_col_first |-> cmd_col_idx == 6'd0);

  a_col_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_col_valid && !cmd_col_first |->
      cmd_col_idx == page_col_q + 6'd1 && cmd_col_page == page_idx_q &&
      cmd_col_code == page_code_q);

  a_col_idx_range :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_col_valid |-> cmd_col_idx < 6'(NB_MAX));

  // bgn_top addresses the descriptor lookup with the column, and it answers one cycle later
  a_col_desc_known :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_col_valid |=> !$isunknown(
      reg_syn_col_desc
  ));

  // A page is at least three columns long, so its first column is never its last
  a_col_last_not_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_col_valid && cmd_col_last |-> cmd_col_idx >= 6'd2);

  // PAGE ANSWERS
  // Every page gets exactly one answer, a fixed number of cycles after its last column
  a_page_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_col_valid && cmd_col_last |->
      ##PAGE_LATENCY syn_page_valid && syn_page_idx == $past(
      cmd_col_page, PAGE_LATENCY
  ));

  a_page_answer_owed :
  assert property (@(posedge clk) disable iff (!rst_n) syn_page_valid |-> $past(
      cmd_col_valid && cmd_col_last, PAGE_LATENCY
  ));

  a_page_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(syn_page_valid));

  a_page_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) syn_page_valid |-> !$isunknown(
      {syn_page_idx, syn_page_zero, syn_page_erased}
  ));

  // CRC INPUT FRAMING
  logic crc_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_open_q <= 1'b0;
    end else if (syn_crc_in_valid) begin
      crc_open_q <= !syn_crc_in_last;
    end
  end

  a_crc_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(syn_crc_in_valid));

  a_crc_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) syn_crc_in_valid |-> !$isunknown(
      {syn_crc_in_bytes, syn_crc_in_first, syn_crc_in_last}
  ));

  a_crc_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_crc_in_valid |-> syn_crc_in_first == !crc_open_q);

  a_crc_bytes_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_crc_in_valid |-> syn_crc_in_bytes >= 6'd1 && syn_crc_in_bytes <= 6'(BEAT_BYTES));

  // CRC ANSWERS
  a_crc_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_crc_in_valid && syn_crc_in_last |-> ##CRC_LATENCY syn_crc_done);

  a_crc_answer_owed :
  assert property (@(posedge clk) disable iff (!rst_n) syn_crc_done |-> $past(
      syn_crc_in_valid && syn_crc_in_last, CRC_LATENCY
  ));

  a_crc_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(syn_crc_done));

  a_crc_ok_known :
  assert property (@(posedge clk) disable iff (!rst_n) syn_crc_done |-> !$isunknown(syn_crc_ok));

endmodule

bind bgn_syn bgn_syn_chk u_bgn_syn_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cmd_col_valid   (cmd_col_valid),
    .cmd_col_first   (cmd_col_first),
    .cmd_col_last    (cmd_col_last),
    .cmd_col_idx     (cmd_col_idx),
    .cmd_col_page    (cmd_col_page),
    .cmd_col_code    (cmd_col_code),
    .reg_syn_col_desc(reg_syn_col_desc),
    .syn_page_valid  (syn_page_valid),
    .syn_page_idx    (syn_page_idx),
    .syn_page_zero   (syn_page_zero),
    .syn_page_erased (syn_page_erased),
    .syn_crc_in_valid(syn_crc_in_valid),
    .syn_crc_in_bytes(syn_crc_in_bytes),
    .syn_crc_in_first(syn_crc_in_first),
    .syn_crc_in_last (syn_crc_in_last),
    .syn_crc_done    (syn_crc_done),
    .syn_crc_ok      (syn_crc_ok)
);
