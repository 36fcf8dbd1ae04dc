// Forward ring slot: one forward ECN with its column message and output rows.
module bgn_cnu_fwd_slot #(
    parameter integer ADDR_W = 7
) (
    clk,
    rst_n,
    fwd_flush,
    fwd_start,
    fwd_pass,
    fwd_addr,
    fwd_in_msg,
    fwd_p_msg,
    fwd_rows,
    fwd_busy,
    fwd_cur_addr,
    fwd_out_valid,
    fwd_out_step,
    fwd_out_addr
);

  `include "bgn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire fwd_flush;
  input wire fwd_start;
  input wire fwd_pass;
  input wire [ADDR_W-1:0] fwd_addr;
  input wire [BGN_MSG_W-1:0] fwd_in_msg;
  input wire [BGN_MSG_W-1:0] fwd_p_msg;
  output wire [BGN_MSG_W-1:0] fwd_rows;
  output wire fwd_busy;
  output wire [ADDR_W-1:0] fwd_cur_addr;
  output wire fwd_out_valid;
  output wire [BGN_NM_W-1:0] fwd_out_step;
  output wire [ADDR_W-1:0] fwd_out_addr;

  localparam integer ENT_W = BGN_ENTRY_MSG_W;
  localparam [1:0] MODE_ECN = 2'd0;
  localparam [1:0] MODE_PASS_Q = 2'd2;

  // COLUMN MESSAGE AND EDGE ADDRESS
  reg [BGN_MSG_W-1:0] fwd_q_msg_q;
  reg [ADDR_W-1:0] fwd_addr_q;

  always @(posedge clk) begin
    if (fwd_start) begin
      fwd_q_msg_q <= fwd_in_msg;
      fwd_addr_q  <= fwd_addr;
    end
  end

  // ECN
  wire              ecn_ent_valid;
  wire [BGN_NM_W:0] ecn_step;
  wire [ ENT_W-1:0] ecn_ent;
  wire              ecn_out_valid;
  wire [BGN_NM_W:0] ecn_out_step;
  wire [ ENT_W+1:0] ecn_flags_unused;

  bgn_cnu_ecn #(
      .STEPS(BGN_NM)
  ) u_ecn (
      .clk          (clk),
      .rst_n        (rst_n),
      .ecn_flush    (fwd_flush),
      .ecn_start    (fwd_start),
      .ecn_mode     (fwd_pass ? MODE_PASS_Q : MODE_ECN),
      .ecn_p_msg    (fwd_p_msg),
      .ecn_q_msg    (fwd_q_msg_q),
      .ecn_busy     (fwd_busy),
      .ecn_step     (ecn_step),
      .ecn_ent_valid(ecn_ent_valid),
      .ecn_ent      (ecn_ent),
      .ecn_out_busy (ecn_flags_unused[0]),
      .ecn_out_last (ecn_flags_unused[1]),
      .ecn_out_valid(ecn_out_valid),
      .ecn_out_step (ecn_out_step),
      .ecn_out_ent  (ecn_flags_unused[ENT_W+1:2])
  );

  // OUTPUT ROWS
  reg [BGN_MSG_W-1:0] fwd_rows_q;
  reg [ADDR_W-1:0] fwd_out_addr_q;  // a new start may reload fwd_addr_q under the last entry
  integer i;

  always @(posedge clk) begin
    if (ecn_ent_valid) begin
      fwd_out_addr_q <= fwd_addr_q;
    end
    for (i = 0; i < BGN_NM; i = i + 1) begin
      if (ecn_ent_valid && ecn_step == i[BGN_NM_W:0]) begin
        fwd_rows_q[i*ENT_W+:ENT_W] <= ecn_ent;
      end
    end
  end

  assign fwd_rows      = fwd_rows_q;
  assign fwd_out_valid = ecn_out_valid;
  assign fwd_out_step  = ecn_out_step[BGN_NM_W-1:0];
  wire fwd_step_unused = ecn_out_step[BGN_NM_W];
  assign fwd_out_addr = fwd_out_addr_q;
  assign fwd_cur_addr = fwd_addr_q;

endmodule
