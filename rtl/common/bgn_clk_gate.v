// Latch-based integrated clock gate.
module bgn_clk_gate (
    input  wire clk,
    input  wire cg_en,
    input  wire cg_test_en,
    output wire cg_gclk
);

`ifdef BGN_ICG_CELL
  // Synthesis and elaboration use the library gate, so no latch is inferred
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (cg_en),
      .SE  (cg_test_en),
      .GCLK(cg_gclk)
  );
`else
  reg cg_en_latch;

  // Transparent while clk is low, so the enable is stable through the high phase
  // verilator lint_off LATCH
  always @(clk or cg_en or cg_test_en) begin
    if (!clk) begin
      cg_en_latch = cg_en | cg_test_en;
    end
  end
  // verilator lint_on LATCH

  assign cg_gclk = clk & cg_en_latch;
`endif

endmodule
