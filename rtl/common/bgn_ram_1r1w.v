// Two-port RAM wrapper, one read and one write port, registered read data.
module bgn_ram_1r1w #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6,
    // Only the macro tiling has the buffer, because the flip-flop array
    // returns the old word on a collision by itself
    /* verilator lint_off UNUSEDPARAM */
    parameter [0:0]   COLLISION_BUFFER = 1'b1
    /* verilator lint_on UNUSEDPARAM */
) (
    input  wire              clk,
    input  wire              ram_wr_en,
    input  wire [ADDR_W-1:0] ram_wr_addr,
    input  wire [ WIDTH-1:0] ram_wr_data,
    input  wire              ram_rd_en,
    input  wire [ADDR_W-1:0] ram_rd_addr,
    output wire [ WIDTH-1:0] ram_rd_data
);

  // Synthesis defines BGN_RAM_MACROS, and arrays over 4,096 bits then map to
  // fakeregfile macros here, the only place in the design that names them
`ifdef BGN_RAM_MACROS
  localparam [0:0] USE_MACROS = (WIDTH * DEPTH > 4096);
`else
  localparam [0:0] USE_MACROS = 1'b0;
`endif

  localparam integer INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  generate
    if (USE_MACROS) begin : g_macro
      bgn_ram_1r1w_macro #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W),
          .COLLISION_BUFFER(COLLISION_BUFFER)
      ) u_macro (
          .clk        (clk),
          .ram_wr_en  (ram_wr_en),
          .ram_wr_addr(ram_wr_addr),
          .ram_wr_data(ram_wr_data),
          .ram_rd_en  (ram_rd_en),
          .ram_rd_addr(ram_rd_addr),
          .ram_rd_data(ram_rd_data)
      );
    end else begin : g_array
      reg [WIDTH-1:0] ram_mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rd_data_q;

      wire [INDEX_W-1:0] wr_index = ram_wr_addr[INDEX_W-1:0];
      wire [INDEX_W-1:0] rd_index = ram_rd_addr[INDEX_W-1:0];

      // An address field wider than the depth needs is held below DEPTH by its user
      if (INDEX_W < ADDR_W) begin : g_index_pad
        wire index_unused = ^{ram_wr_addr[ADDR_W-1:INDEX_W], ram_rd_addr[ADDR_W-1:INDEX_W]};
      end

      // A read of the address written in the same cycle returns the old word
      always @(posedge clk) begin
        if (ram_wr_en) begin
          ram_mem_q[wr_index] <= ram_wr_data;
        end
        if (ram_rd_en) begin
          ram_rd_data_q <= ram_mem_q[rd_index];
        end
      end

      assign ram_rd_data = ram_rd_data_q;
    end
  endgenerate

endmodule
