// Input assertions for the column accumulator.
`include "bgn_size.vh"

module bgn_col_acc_chk (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           acc_clear,
    input wire                           acc_valid,
    input wire [`BGN_SIZE_COLDESC_W-1:0] acc_desc,
    input wire [      `BGN_SIZE_Z_W-1:0] acc_z
);

  localparam integer ENTRY_W = 15;
  localparam integer NZ_BIT = 14;
  localparam integer SHIFT_LSB = 6;
  localparam integer Z_MIN = 32;
  localparam integer Z_MAX = `BGN_SIZE_Z_MAX;

  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({acc_clear, acc_valid}));

  a_z_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_valid |-> 32'(acc_z) >= Z_MIN && 32'(acc_z) <= Z_MAX);

  // Shifts of nonzero entries must lie below Z, the rotator assumes it
  a_shift0_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_valid && acc_desc[NZ_BIT] |-> acc_desc[SHIFT_LSB+:8] < acc_z);

  a_shift1_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_valid && acc_desc[ENTRY_W+NZ_BIT] |-> acc_desc[ENTRY_W+SHIFT_LSB+:8] < acc_z);

endmodule

bind bgn_col_acc bgn_col_acc_chk u_bgn_col_acc_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .acc_clear(acc_clear),
    .acc_valid(acc_valid),
    .acc_desc (acc_desc),
    .acc_z    (acc_z)
);
