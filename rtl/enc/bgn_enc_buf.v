// Data beat buffer between the front end and the encoder stream, on a two-port RAM.
module bgn_enc_buf #(
    parameter integer WIDTH  = 256,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             buf_in_valid,
    output wire             buf_in_ready,
    input  wire [WIDTH-1:0] buf_in_data,
    output wire             buf_out_valid,
    input  wire             buf_out_ready,
    output wire [WIDTH-1:0] buf_out_data,
    output wire             buf_empty
);

  reg  [ADDR_W:0] wr_ptr_q;
  reg  [ADDR_W:0] rd_ptr_q;
  reg             out_valid_q;

  // The RAM read register is the output stage: a word is read whenever the
  // output is empty or being taken, so a word written in cycle t can leave at t + 2
  wire [ADDR_W:0] stored = wr_ptr_q - rd_ptr_q;
  wire            push = buf_in_valid && buf_in_ready;
  wire            pop = out_valid_q && buf_out_ready;
  wire            ram_read = (stored != {(ADDR_W + 1) {1'b0}}) && (!out_valid_q || pop);

  assign buf_in_ready = (stored != DEPTH[ADDR_W:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q    <= {(ADDR_W + 1) {1'b0}};
      rd_ptr_q    <= {(ADDR_W + 1) {1'b0}};
      out_valid_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (ram_read) begin
        out_valid_q <= 1'b1;
      end else if (pop) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  bgn_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .COLLISION_BUFFER(1'b0)
  ) u_ram (
      .clk        (clk),
      .ram_wr_en  (push),
      .ram_wr_addr(wr_ptr_q[ADDR_W-1:0]),
      .ram_wr_data(buf_in_data),
      .ram_rd_en  (ram_read),
      .ram_rd_addr(rd_ptr_q[ADDR_W-1:0]),
      .ram_rd_data(buf_out_data)
  );

  assign buf_out_valid = out_valid_q;
  assign buf_empty     = !out_valid_q && (stored == {(ADDR_W + 1) {1'b0}});

endmodule
