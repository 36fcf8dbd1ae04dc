// Reset synchronizer, asynchronous assertion and synchronous deassertion.
module bgn_rst_sync #(
    parameter integer STAGES = 2
) (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

  reg [STAGES-1:0] rst_sync_q;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      rst_sync_q <= {STAGES{1'b0}};
    end else begin
      rst_sync_q <= {rst_sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_out = rst_sync_q[STAGES-1];

endmodule
