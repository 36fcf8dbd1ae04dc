// Output assertions for the demapper.
module bgn_llr_chk #(
    parameter integer USER_W = 8,
    parameter integer LATENCY = 3
) (
    input wire              clk,
    input wire              rst_n,
    input wire              llr_cfg_load,
    input wire              llr_in_valid,
    input wire              llr_in_soft,
    input wire [USER_W-1:0] llr_in_user,
    input wire              llr_out_valid,
    input wire [ 16*208-1:0] llr_out_msg,
    input wire [   16*7-1:0] llr_out_floor,
    input wire [USER_W-1:0] llr_out_user
);

  localparam integer SYMS = 16;
  localparam integer ENTRIES = 16;
  localparam integer ENTRY_W = 13;
  localparam integer MSG_W = ENTRIES * ENTRY_W;
  localparam integer COST_W = 7;
  localparam integer SYM_W = 6;
  localparam integer LLR_MAX = 31;

  function automatic [COST_W-1:0] entry_cost(input [MSG_W-1:0] msg, input integer index);
    entry_cost = msg[index*ENTRY_W+SYM_W+:COST_W];
  endfunction

  function automatic [SYM_W-1:0] entry_sym(input [MSG_W-1:0] msg, input integer index);
    entry_sym = msg[index*ENTRY_W+:SYM_W];
  endfunction

  // Every rule of a demapped vector, for one symbol
  function automatic bit vector_ok(input [MSG_W-1:0] msg, input [COST_W-1:0] floor_cost);
    bit ok;
    ok = (entry_cost(msg, 0) == 0) && (floor_cost >= entry_cost(msg, ENTRIES - 1))
        && (floor_cost <= 2 * LLR_MAX);
    for (int k = 1; k < ENTRIES; k++) begin
      if (entry_cost(msg, k) < entry_cost(msg, k - 1)) ok = 0;
      if (entry_cost(msg, k) == entry_cost(msg, k - 1) && entry_sym(msg, k) <= entry_sym(msg, k - 1))
        ok = 0;
      for (int j = 0; j < k; j++) begin
        if (entry_sym(msg, k) == entry_sym(msg, j)) ok = 0;
      end
    end
    return ok;
  endfunction

  // FRAMING
  a_in_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({llr_in_valid, llr_cfg_load}));

  a_in_soft_known :
  assert property (@(posedge clk) disable iff (!rst_n) llr_in_valid |-> !$isunknown(llr_in_soft));

  a_out_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##LATENCY llr_out_valid == $past(llr_in_valid, LATENCY));

  a_out_user :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##LATENCY llr_out_valid |-> llr_out_user == $past(llr_in_user, LATENCY));

  // VECTORS
  // Costs are 7 bits wide, so the 127 limit holds by width alone. The floor
  // is tighter: 22 candidates differ from the hard decision in at most two
  // bits, so the 17th costs at most two bit magnitudes.
  genvar sym;
  generate
    for (sym = 0; sym < SYMS; sym = sym + 1) begin : g_sym
      a_vector :
      assert property (@(posedge clk) disable iff (!rst_n)
          llr_out_valid |-> vector_ok(
              llr_out_msg[sym*MSG_W+:MSG_W], llr_out_floor[sym*COST_W+:COST_W]
          ));

      a_known :
      assert property (@(posedge clk) disable iff (!rst_n)
          llr_out_valid |-> !$isunknown({llr_out_msg[sym*MSG_W+:MSG_W],
                                         llr_out_floor[sym*COST_W+:COST_W]}));
    end
  endgenerate

endmodule

bind bgn_llr bgn_llr_chk #(
    .USER_W (USER_W),
    .LATENCY(LLR_LATENCY)
) u_bgn_llr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .llr_cfg_load (llr_cfg_load),
    .llr_in_valid (llr_in_valid),
    .llr_in_soft  (llr_in_soft),
    .llr_in_user  (llr_in_user),
    .llr_out_valid(llr_out_valid),
    .llr_out_msg  (llr_out_msg),
    .llr_out_floor(llr_out_floor),
    .llr_out_user (llr_out_user)
);
