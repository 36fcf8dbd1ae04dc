// Small first-word-fall-through queue in flops, with a synchronous flush.
module bgn_sch_queue #(
    parameter integer WIDTH  = 8,
    parameter integer DEPTH  = 16,
    parameter integer ADDR_W = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             queue_flush,
    input  wire             queue_push,
    input  wire [WIDTH-1:0] queue_push_data,
    input  wire             queue_pop,
    output wire             queue_valid,
    output wire [WIDTH-1:0] queue_head
);

  reg [WIDTH-1:0] queue_mem_q[0:DEPTH-1];
  reg [ADDR_W:0] queue_wr_ptr_q;
  reg [ADDR_W:0] queue_rd_ptr_q;

  assign queue_valid = (queue_wr_ptr_q != queue_rd_ptr_q);
  assign queue_head  = queue_mem_q[queue_rd_ptr_q[ADDR_W-1:0]];

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_ptr_q <= {(ADDR_W + 1) {1'b0}};
      queue_rd_ptr_q <= {(ADDR_W + 1) {1'b0}};
    end else if (queue_flush) begin
      queue_wr_ptr_q <= {(ADDR_W + 1) {1'b0}};
      queue_rd_ptr_q <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (queue_push) begin
        queue_wr_ptr_q <= queue_wr_ptr_q + 1'b1;
      end
      if (queue_pop && queue_valid) begin
        queue_rd_ptr_q <= queue_rd_ptr_q + 1'b1;
      end
    end
  end

  // STORAGE
  always @(posedge clk) begin
    if (queue_push && !queue_flush) begin
      queue_mem_q[queue_wr_ptr_q[ADDR_W-1:0]] <= queue_push_data;
    end
  end

endmodule
