// Gate-level models of the ASAP7 fakeram7 and fakeregfile macros, memory unknown until written.

// The macro pin shells over these models are in dv/common/ram_macro_shells.v
/* verilator lint_off DECLFILENAME */

// ONE-PORT MODEL
// A write puts unknown data on rd_out, because the macro changes its read data on every access.
// An unknown enable, write enable or address makes every word it could reach unknown.
module gate_fakeram #(
    parameter integer WORDS  = 256,
    parameter integer BITS   = 32,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [  BITS-1:0] wd_in,
    output reg  [  BITS-1:0] rd_out
);

  reg     [BITS-1:0] mem  [0:WORDS-1];
  integer            word;

  always @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if (ce_in !== 1'b1 || we_in !== 1'b0) begin
        rd_out <= {BITS{1'bx}};
      end else begin
        rd_out <= mem[addr_in];
      end
      if (we_in !== 1'b0 && ^addr_in === 1'bx) begin
        for (word = 0; word < WORDS; word = word + 1) begin
          mem[word] <= {BITS{1'bx}};
        end
      end else if (we_in !== 1'b0 && addr_in < WORDS) begin
        mem[addr_in] <= (ce_in === 1'b1 && we_in === 1'b1) ? wd_in : {BITS{1'bx}};
      end
    end
  end

endmodule

// TWO-PORT MODEL
// A read of the word written at the same edge returns the old word.
module gate_fakeregfile #(
    parameter integer WORDS  = 128,
    parameter integer BITS   = 64,
    parameter integer ADDR_W = 7
) (
    input  wire              rclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output reg  [  BITS-1:0] rdata_out,
    input  wire              wclk,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [  BITS-1:0] wdata_in,
    input  wire [  BITS-1:0] wmask_in
);

  reg     [BITS-1:0] mem        [0:WORDS-1];
  reg     [BITS-1:0] write_bits;
  integer            word;

  // WRITE PORT
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      write_bits = (wen_in === 1'b1) ? wmask_in : wmask_in & {BITS{1'bx}};
      if (^waddr_in === 1'bx) begin
        for (word = 0; word < WORDS; word = word + 1) begin
          mem[word] <= (mem[word] & ~write_bits) | ({BITS{1'bx}} & write_bits);
        end
      end else if (waddr_in < WORDS) begin
        mem[waddr_in] <= (mem[waddr_in] & ~write_bits) | (wdata_in & write_bits);
      end
    end
  end

  // READ PORT
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {BITS{1'bx}};
    end
  end

endmodule
