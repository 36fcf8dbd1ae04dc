// Lockstep assertion for the sixteen check-node lanes.
module bgn_cnu_chk #(
    parameter integer LANES = 16
) (
    input wire             clk,
    input wire             rst_n,
    input wire [LANES-1:0] lane_valid,
    input wire [LANES-1:0] lane_first,
    input wire [LANES-1:0] lane_last
);

  // LANES AGREE
  a_lanes_valid :
  assert property (@(posedge clk) disable iff (!rst_n) lane_valid == '0 || lane_valid == '1);

  a_lanes_first :
  assert property (@(posedge clk) disable iff (!rst_n) lane_first == '0 || lane_first == '1);

  a_lanes_last :
  assert property (@(posedge clk) disable iff (!rst_n) lane_last == '0 || lane_last == '1);

endmodule

bind bgn_cnu bgn_cnu_chk #(
    .LANES(LANES)
) u_bgn_cnu_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .lane_valid(lane_valid),
    .lane_first(lane_first),
    .lane_last (lane_last)
);
