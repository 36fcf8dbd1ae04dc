// GF(64) inverse over x^6 + x + 1, with the inverse of 0 taken as 0.
module bgn_gf_inv (
    input  wire [5:0] gf_a,
    output wire [5:0] gf_inv
);

  localparam integer SYM_W = 6;
  localparam integer FIELD_SIZE = 64;
  localparam [6:0] FIELD_POLY = 7'h43;

  // Table of all 64 inverses, built at elaboration by exhaustive search
  function automatic [SYM_W-1:0] field_mul;
    input [SYM_W-1:0] a;
    input [SYM_W-1:0] b;
    reg [SYM_W:0] acc;
    reg [SYM_W:0] shifted;
    integer k;
    begin
      acc = {(SYM_W + 1) {1'b0}};
      shifted = {1'b0, a};
      for (k = 0; k < SYM_W; k = k + 1) begin
        if (b[k]) begin
          acc = acc ^ shifted;
        end
        shifted = shifted << 1;
        if (shifted[SYM_W]) begin
          shifted = shifted ^ FIELD_POLY;
        end
      end
      field_mul = acc[SYM_W-1:0];
    end
  endfunction

  function automatic [FIELD_SIZE*SYM_W-1:0] inverse_table;
    input integer unused;
    integer a;
    integer b;
    begin
      inverse_table = {(FIELD_SIZE * SYM_W) {1'b0}};
      for (a = 1; a < FIELD_SIZE; a = a + 1) begin
        for (b = 1; b < FIELD_SIZE; b = b + 1) begin
          if (field_mul(a[SYM_W-1:0], b[SYM_W-1:0]) == 1) begin
            inverse_table[a*SYM_W+:SYM_W] = b[SYM_W-1:0];
          end
        end
      end
    end
  endfunction

  localparam [FIELD_SIZE*SYM_W-1:0] INV_TABLE = inverse_table(0);

  assign gf_inv = INV_TABLE[gf_a*SYM_W+:SYM_W];

endmodule
