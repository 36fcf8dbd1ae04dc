// Handshake and occupancy assertions for bgn_fifo.
module bgn_fifo_chk #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 4,
    parameter integer ADDR_W = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire             fifo_in_valid,
    input wire             fifo_in_ready,
    input wire [WIDTH-1:0] fifo_in_data,
    input wire             fifo_out_valid,
    input wire             fifo_out_ready,
    input wire [WIDTH-1:0] fifo_out_data,
    input wire [ ADDR_W:0] fifo_count
);

  initial begin
    assert ((1 << ADDR_W) == DEPTH && DEPTH >= 2)
    else $fatal(1, "bgn_fifo: DEPTH must be 2 ** ADDR_W and at least 2");
  end

  // OCCUPANCY
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fifo_count) <= DEPTH);

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_in_valid && fifo_in_ready |-> 32'(fifo_count) < DEPTH);

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_out_valid |-> fifo_count != 0);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 fifo_count == $past(
      fifo_count
  ) + ($past(
      fifo_in_valid && fifo_in_ready
  ) ? 1 : 0) - ($past(
      fifo_out_valid && fifo_out_ready
  ) ? 1 : 0));

  // OUTPUT HANDSHAKE
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_out_valid && !fifo_out_ready |=> fifo_out_valid && $stable(
      fifo_out_data
  ));

  // Producer side, checked here so every user of the FIFO gets it
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_in_valid && !fifo_in_ready |=> fifo_in_valid && $stable(
      fifo_in_data
  ));

endmodule

bind bgn_fifo bgn_fifo_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_bgn_fifo_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .fifo_in_valid (fifo_in_valid),
    .fifo_in_ready (fifo_in_ready),
    .fifo_in_data  (fifo_in_data),
    .fifo_out_valid(fifo_out_valid),
    .fifo_out_ready(fifo_out_ready),
    .fifo_out_data (fifo_out_data),
    .fifo_count    (fifo_count)
);
