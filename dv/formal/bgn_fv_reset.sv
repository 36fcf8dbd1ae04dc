// Reset of the formal wrappers, asserted in the first cycle of every trace.
module bgn_fv_reset (
    input  wire clk,
    input  wire rst_n,
    output reg  fv_past_q  // the previous cycle was out of reset
);

  reg fv_first_q = 1'b1;

  always @(posedge clk) begin
    fv_first_q <= 1'b0;
  end

  always @(*) begin
    if (fv_first_q) assume (!rst_n);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_past_q <= 1'b0;
    end else begin
      fv_past_q <= 1'b1;
    end
  end

endmodule
