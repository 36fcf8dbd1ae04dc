// Behavioural model of a fakeram7 one-port macro.
module ramtile_fakeram #(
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

  import ramtile_dpi_pkg::*;

  reg     [BITS-1:0] mem      [0:WORDS-1];
  integer            macro_id;

  initial macro_id = ramtile_macro_register($sformatf("%m"), 0, WORDS, BITS);

  // A write changes the read data too. It is scrambled here, so a wrapper
  // that keeps using the data of an earlier read fails.
  always @(posedge clk) begin
    if (ce_in) begin
      ramtile_macro_access(macro_id, we_in ? 0 : 1, we_in ? 1 : 0);
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= ramtile_noise_word#(BITS)::draw();
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
