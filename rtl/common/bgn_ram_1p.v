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

  // Synthesis defines BGN_RAM_MACROS, and arrays over 4,096 bits then map to
  // fakeram7 macros here, the only place in the design that names them.
  // Note that a macro changes its read data on every access, so read data is
  // valid only in the cycle after a read.
`ifdef BGN_RAM_MACROS
  localparam [0:0] USE_MACROS = (WIDTH * DEPTH > 4096);
`else
  localparam [0:0] USE_MACROS = 1'b0;
`endif

  localparam integer INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  generate
    if (USE_MACROS) begin : g_macro
      bgn_ram_1p_macro #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_macro (
          .clk      (clk),
          .ram_ce   (ram_ce),
          .ram_we   (ram_we),
          .ram_addr (ram_addr),
          .ram_wdata(ram_wdata),
          .ram_rdata(ram_rdata)
      );
    end else begin : g_array
      reg [WIDTH-1:0] ram_mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata_q;

      wire [INDEX_W-1:0] ram_index = ram_addr[INDEX_W-1:0];

      // An address field wider than the depth needs is held below DEPTH by its user
      if (INDEX_W < ADDR_W) begin : g_index_pad
        wire index_unused = ^ram_addr[ADDR_W-1:INDEX_W];
      end

      always @(posedge clk) begin
        if (ram_ce && ram_we) begin
          ram_mem_q[ram_index] <= ram_wdata;
        end
        if (ram_ce && !ram_we) begin
          ram_rdata_q <= ram_mem_q[ram_index];
        end
      end

      assign ram_rdata = ram_rdata_q;
    end
  endgenerate

endmodule
