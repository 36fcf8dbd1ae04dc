// Scales every symbol lane of a column word by one GF(64) coefficient.
`include "bgn_size.vh"

module bgn_gf_mul_col #(
    parameter integer LANES = `BGN_SIZE_Z_MAX
) (
    input wire [6*LANES-1:0] gf_col_in,
    input wire [`BGN_SIZE_GF_BITS-1:0] gf_coef,
    output wire [6*LANES-1:0] gf_col_out
);

  localparam integer SYM_W = 6;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      bgn_gf_mul u_mul (
          .gf_a(gf_col_in[lane*SYM_W+:SYM_W]),
          .gf_b(gf_coef),
          .gf_p(gf_col_out[lane*SYM_W+:SYM_W])
      );
    end
  endgenerate

endmodule
