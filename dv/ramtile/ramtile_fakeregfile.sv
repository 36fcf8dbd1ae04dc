// Behavioural model of a fakeregfile two-port macro.
module ramtile_fakeregfile #(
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

  import ramtile_dpi_pkg::*;

  reg     [BITS-1:0] mem      [0:WORDS-1];
  integer            macro_id;

  initial macro_id = ramtile_macro_register($sformatf("%m"), 1, WORDS, BITS);

  // The library leaves a read of the word being written in the same cycle
  // undefined. The model returns the old word, or noise under the plusarg
  // ramtile_strict_collision.
  reg strict_collision;
  initial strict_collision = $test$plusargs("ramtile_strict_collision") != 0;

  // WRITE PORT
  // A mask bit of one writes its data bit
  always @(posedge wclk) begin
    if (wen_in) begin
      ramtile_macro_access(macro_id, 0, 1);
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ PORT
  always @(posedge rclk) begin
    if (ren_in) begin
      ramtile_macro_access(macro_id, 1, 0);
      if (strict_collision && wen_in && waddr_in == raddr_in) begin
        rdata_out <= ramtile_noise_word#(BITS)::draw();
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end
  end

endmodule
