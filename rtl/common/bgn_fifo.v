// First-word-fall-through FIFO with a registered output stage.
module bgn_fifo #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 4,
    parameter integer ADDR_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             fifo_in_valid,
    output wire             fifo_in_ready,
    input  wire [WIDTH-1:0] fifo_in_data,
    output wire             fifo_out_valid,
    input  wire             fifo_out_ready,
    output wire [WIDTH-1:0] fifo_out_data,
    output wire [ ADDR_W:0] fifo_count
);

  // STORAGE
  reg  [WIDTH-1:0] fifo_mem_q                                                 [0:DEPTH-1];
  reg  [ ADDR_W:0] fifo_wr_ptr_q;
  reg  [ ADDR_W:0] fifo_rd_ptr_q;
  reg              fifo_out_valid_q;
  reg  [WIDTH-1:0] fifo_out_data_q;

  wire [ ADDR_W:0] fifo_mem_count = fifo_wr_ptr_q - fifo_rd_ptr_q;
  wire             fifo_mem_empty = (fifo_mem_count == {(ADDR_W + 1) {1'b0}});
  wire             fifo_push = fifo_in_valid && fifo_in_ready;
  wire             fifo_pop = fifo_out_valid_q && fifo_out_ready;

  // The output register refills whenever it is empty or being drained. With
  // the array empty, a push goes straight to the output register.
  wire             fifo_load = !fifo_out_valid_q || fifo_pop;
  wire             fifo_bypass = fifo_load && fifo_mem_empty;
  wire             fifo_mem_wr = fifo_push && !fifo_bypass;
  wire             fifo_mem_rd = fifo_load && !fifo_mem_empty;

  assign fifo_count    = fifo_mem_count + {{ADDR_W{1'b0}}, fifo_out_valid_q};
  assign fifo_in_ready = (fifo_count != DEPTH[ADDR_W:0]);

  // POINTERS AND OUTPUT STAGE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q    <= {(ADDR_W + 1) {1'b0}};
      fifo_rd_ptr_q    <= {(ADDR_W + 1) {1'b0}};
      fifo_out_valid_q <= 1'b0;
    end else begin
      if (fifo_mem_wr) begin
        fifo_wr_ptr_q <= fifo_wr_ptr_q + 1'b1;
      end
      if (fifo_mem_rd) begin
        fifo_rd_ptr_q <= fifo_rd_ptr_q + 1'b1;
      end
      if (fifo_load) begin
        fifo_out_valid_q <= fifo_mem_rd || fifo_push;
      end
    end
  end

  // DATA
  always @(posedge clk) begin
    if (fifo_mem_wr) begin
      fifo_mem_q[fifo_wr_ptr_q[ADDR_W-1:0]] <= fifo_in_data;
    end
    if (fifo_mem_rd) begin
      fifo_out_data_q <= fifo_mem_q[fifo_rd_ptr_q[ADDR_W-1:0]];
    end else if (fifo_bypass && fifo_push) begin
      fifo_out_data_q <= fifo_in_data;
    end
  end

  assign fifo_out_valid = fifo_out_valid_q;
  assign fifo_out_data  = fifo_out_data_q;

endmodule
