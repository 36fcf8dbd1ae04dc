// Two-port RAM wrapper, one read and one write port, registered read data.
module bgn_ram_1r1w #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6
) (
    input  wire              clk,
    input  wire              ram_wr_en,
    input  wire [ADDR_W-1:0] ram_wr_addr,
    input  wire [ WIDTH-1:0] ram_wr_data,
    input  wire              ram_rd_en,
    input  wire [ADDR_W-1:0] ram_rd_addr,
    output wire [ WIDTH-1:0] ram_rd_data
);

  reg [WIDTH-1:0] ram_mem_q[0:DEPTH-1];
  reg [WIDTH-1:0] ram_rd_data_q;

  // A read of the address written in the same cycle returns the old word
  always @(posedge clk) begin
    if (ram_wr_en) begin
      ram_mem_q[ram_wr_addr] <= ram_wr_data;
    end
    if (ram_rd_en) begin
      ram_rd_data_q <= ram_mem_q[ram_rd_addr];
    end
  end

  assign ram_rd_data = ram_rd_data_q;

endmodule
