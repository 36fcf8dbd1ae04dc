// GF(64) multiplier over x^6 + x + 1.
module bgn_gf_mul (
    input  wire [5:0] gf_a,
    input  wire [5:0] gf_b,
    output wire [5:0] gf_p
);

  localparam integer SYM_W = 6;
  localparam integer PROD_W = 2 * SYM_W - 1;

  // CARRY-LESS PRODUCT
  reg [PROD_W-1:0] gf_prod;
  integer i;
  integer j;

  always @(*) begin
    gf_prod = {PROD_W{1'b0}};
    for (i = 0; i < SYM_W; i = i + 1) begin
      for (j = 0; j < SYM_W; j = j + 1) begin
        gf_prod[i+j] = gf_prod[i+j] ^ (gf_a[i] & gf_b[j]);
      end
    end
  end

  // REDUCTION
  // x^6 = x + 1, so x^(6+k) folds onto bits k and k+1
  assign gf_p[0] = gf_prod[0] ^ gf_prod[6];
  assign gf_p[1] = gf_prod[1] ^ gf_prod[6] ^ gf_prod[7];
  assign gf_p[2] = gf_prod[2] ^ gf_prod[7] ^ gf_prod[8];
  assign gf_p[3] = gf_prod[3] ^ gf_prod[8] ^ gf_prod[9];
  assign gf_p[4] = gf_prod[4] ^ gf_prod[9] ^ gf_prod[10];
  assign gf_p[5] = gf_prod[5] ^ gf_prod[10];

endmodule
