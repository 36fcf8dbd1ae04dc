// Backward sequencer: queues complete checks and arms one edge a cycle, last edge first.
module bgn_cnu_seq #(
    parameter integer ADDR_W  = 6,
    parameter integer QDEPTH  = 32,
    parameter integer QADDR_W = 5
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              seq_flush,
    input  wire              seq_push,
    input  wire [ADDR_W-1:0] seq_push_last,
    output wire              seq_arm,
    output wire [       1:0] seq_arm_kind,
    output wire [ADDR_W-1:0] seq_arm_addr,
    output wire [ADDR_W-1:0] seq_arm_fwd_addr,
    output wire [ QADDR_W:0] seq_queue_count
);

  localparam [1:0] KIND_MID = 2'd0;
  localparam [1:0] KIND_SEED = 2'd1;
  localparam [1:0] KIND_TAIL = 2'd2;

  // CHECK QUEUE
  // Holds the last-edge address of every check that is complete and not yet
  // armed.
  reg  [ADDR_W-1:0] seq_queue_q                                           [0:QDEPTH-1];
  reg  [ QADDR_W:0] seq_wr_ptr_q;
  reg  [ QADDR_W:0] seq_rd_ptr_q;

  wire [ QADDR_W:0] queue_count = seq_wr_ptr_q - seq_rd_ptr_q;
  wire              queue_valid = (queue_count != {(QADDR_W + 1) {1'b0}});
  wire [ADDR_W-1:0] queue_head = seq_queue_q[seq_rd_ptr_q[QADDR_W-1:0]];

  // ARMING STATE
  reg               seq_busy_q;
  reg  [ADDR_W-1:0] seq_cur_q;
  reg  [ADDR_W-1:0] seq_first_q;
  reg  [ADDR_W-1:0] seq_prev_last_q;

  wire              arm_head = !seq_busy_q && queue_valid;
  wire              arm_tail = seq_busy_q && (seq_cur_q == seq_first_q);
  wire [ADDR_W-1:0] arm_addr = seq_busy_q ? seq_cur_q : queue_head;

  always @(posedge clk) begin
    if (seq_push) begin
      seq_queue_q[seq_wr_ptr_q[QADDR_W-1:0]] <= seq_push_last;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_wr_ptr_q    <= {(QADDR_W + 1) {1'b0}};
      seq_rd_ptr_q    <= {(QADDR_W + 1) {1'b0}};
      seq_busy_q      <= 1'b0;
      seq_cur_q       <= {ADDR_W{1'b0}};
      seq_first_q     <= {ADDR_W{1'b0}};
      seq_prev_last_q <= {ADDR_W{1'b1}};
    end else if (seq_flush) begin
      seq_wr_ptr_q    <= {(QADDR_W + 1) {1'b0}};
      seq_rd_ptr_q    <= {(QADDR_W + 1) {1'b0}};
      seq_busy_q      <= 1'b0;
      seq_prev_last_q <= {ADDR_W{1'b1}};
    end else begin
      if (seq_push) begin
        seq_wr_ptr_q <= seq_wr_ptr_q + {{QADDR_W{1'b0}}, 1'b1};
      end
      if (arm_head) begin
        seq_rd_ptr_q    <= seq_rd_ptr_q + {{QADDR_W{1'b0}}, 1'b1};
        seq_busy_q      <= 1'b1;
        seq_cur_q       <= queue_head - {{(ADDR_W - 1) {1'b0}}, 1'b1};
        seq_first_q     <= seq_prev_last_q + {{(ADDR_W - 1) {1'b0}}, 1'b1};
        seq_prev_last_q <= queue_head;
      end else if (seq_busy_q) begin
        seq_busy_q <= !arm_tail;
        seq_cur_q  <= seq_cur_q - {{(ADDR_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  assign seq_arm = seq_busy_q || arm_head;
  assign seq_arm_kind = arm_head ? KIND_SEED : (arm_tail ? KIND_TAIL : KIND_MID);
  assign seq_arm_addr = arm_addr;
  assign seq_arm_fwd_addr = arm_addr - {{(ADDR_W - 1) {1'b0}}, 1'b1};
  assign seq_queue_count = queue_count;

endmodule
