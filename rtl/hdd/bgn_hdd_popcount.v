// Two-stage pipelined count of the set bits of a column-wide vector.
`include "bgn_size.vh"

module bgn_hdd_popcount #(
    parameter integer WIDTH   = `BGN_SIZE_COL_BITS,
    parameter integer GROUP   = 48,
    parameter integer COUNT_W = $clog2(WIDTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               pop_en_s0,
    input  wire [  WIDTH-1:0] pop_bits_s0,
    output reg  [COUNT_W-1:0] pop_count_s2
);

  localparam integer GROUPS = WIDTH / GROUP;
  localparam integer GROUP_COUNT_W = $clog2(GROUP + 1);

  function [GROUP_COUNT_W-1:0] group_ones;
    input [GROUP-1:0] bits;
    integer bit_index;
    begin
      group_ones = {GROUP_COUNT_W{1'b0}};
      for (bit_index = 0; bit_index < GROUP; bit_index = bit_index + 1) begin
        group_ones = group_ones + {{(GROUP_COUNT_W - 1) {1'b0}}, bits[bit_index]};
      end
    end
  endfunction

  // GROUP COUNTS
  reg [GROUPS*GROUP_COUNT_W-1:0] group_count_s1;
  reg                            pop_en_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_en_s1 <= 1'b0;
    end else begin
      pop_en_s1 <= pop_en_s0;
    end
  end

  always @(posedge clk) begin : group_stage
    integer group;
    if (pop_en_s0) begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        group_count_s1[group*GROUP_COUNT_W+:GROUP_COUNT_W] <=
            group_ones(pop_bits_s0[group*GROUP+:GROUP]);
      end
    end
  end

  // TOTAL
  reg [COUNT_W-1:0] total_s1;

  always @(*) begin : total_count
    integer group;
    total_s1 = {COUNT_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      total_s1 = total_s1 + {{(COUNT_W - GROUP_COUNT_W) {1'b0}},
          group_count_s1[group*GROUP_COUNT_W+:GROUP_COUNT_W]};
    end
  end

  always @(posedge clk) begin
    if (pop_en_s1) begin
      pop_count_s2 <= total_s1;
    end
  end

endmodule
