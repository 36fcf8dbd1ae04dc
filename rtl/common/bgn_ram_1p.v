// One-port RAM wrapper with the timing of the ASAP7 fakeram macros.
module bgn_ram_1p #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ram_ce,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    output wire [ WIDTH-1:0] ram_rdata
);

  // Behavioural array. Synthesis with BGN_RAM_MACROS defined maps arrays over
  // 4,096 bits to fakeram7 macros here, and nowhere else in the design.
  reg [WIDTH-1:0] ram_mem_q[0:DEPTH-1];
  reg [WIDTH-1:0] ram_rdata_q;

  always @(posedge clk) begin
    if (ram_ce && ram_we) begin
      ram_mem_q[ram_addr] <= ram_wdata;
    end
    if (ram_ce && !ram_we) begin
      ram_rdata_q <= ram_mem_q[ram_addr];
    end
  end

  assign ram_rdata = ram_rdata_q;

endmodule
