// Tiling of a one-port RAM onto ASAP7 fakeram7 macros, for synthesis only.
module bgn_ram_1p_macro #(
    parameter integer WIDTH  = 256,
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

  // MACRO CHOICE
  // Macro m has macro_depth(m) words of macro_width(m) bits. The tiling with
  // the smallest footprint is used, the one with fewer macros on a tie.
  localparam integer MACROS = 9;

  function automatic integer macro_depth;
    input integer m;
    begin
      case (m)
        0: macro_depth = 256;
        1: macro_depth = 64;
        2: macro_depth = 2048;
        3: macro_depth = 128;
        4: macro_depth = 256;
        5: macro_depth = 256;
        6: macro_depth = 64;
        7: macro_depth = 64;
        default: macro_depth = 64;
      endcase
    end
  endfunction

  function automatic integer macro_width;
    input integer m;
    begin
      case (m)
        0: macro_width = 256;
        1: macro_width = 256;
        2: macro_width = 39;
        3: macro_width = 64;
        4: macro_width = 32;
        5: macro_width = 34;
        6: macro_width = 21;
        7: macro_width = 25;
        default: macro_width = 28;
      endcase
    end
  endfunction

  // Footprint with a 2 um placement halo, in units of 0.1 um2
  function automatic integer macro_area;
    input integer m;
    begin
      case (m)
        0: macro_area = 32780;
        1: macro_area = 18923;
        2: macro_area = 41507;
        3: macro_area = 5304;
        4: macro_area = 5686;
        5: macro_area = 5948;
        6: macro_area = 1446;
        7: macro_area = 1711;
        default: macro_area = 1863;
      endcase
    end
  endfunction

  `include "bgn_ram_tiling.vh"

  // ADDRESS SPLIT
  wire [EXT_ADDR_W-1:0] ram_addr_ext = {{(EXT_ADDR_W - ADDR_W) {1'b0}}, ram_addr};
  wire [MACRO_ADDR_W-1:0] ram_word = ram_addr_ext[MACRO_ADDR_W-1:0];
  wire [BANK_W-1:0] ram_bank;
  reg [BANK_W-1:0] ram_bank_q;
  wire [PAD_W-1:0] ram_wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, ram_wdata};
  wire [PAD_W-1:0] ram_bank_rdata[0:BANKS-1];

  generate
    if (BANKS > 1) begin : g_bank_sel
      assign ram_bank = ram_addr_ext[MACRO_ADDR_W+:BANK_W];
    end else begin : g_one_bank
      assign ram_bank = 1'b0;
    end
  endgenerate

  // The bank of the last read selects the output, as the macros hold
  // their read data only until the next access
  always @(posedge clk) begin
    if (ram_ce && !ram_we) begin
      ram_bank_q <= ram_bank;
    end
  end

  assign ram_rdata = ram_bank_rdata[ram_bank_q][WIDTH-1:0];

  // TILES
  genvar bank;
  genvar slice;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire bank_ce = ram_ce && (ram_bank == bank);

      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
        wire [MACRO_WIDTH-1:0] tile_wdata = ram_wdata_pad[slice*MACRO_WIDTH+:MACRO_WIDTH];
        wire [MACRO_WIDTH-1:0] tile_rdata;

        assign ram_bank_rdata[bank][slice*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        case (MACRO)
          0: begin : g_256x256
            fakeram7_256x256 u_ram (
                .clk    (clk),
                .ce_in  (bank_ce),
                .we_in  (ram_we),
                .addr_in(ram_word),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : g_64x256
            fakeram7_64x256 u_ram (
                .clk    (clk),
                .ce_in  (bank_ce),
                .we_in  (ram_we),
                .addr_in(ram_word),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : g_2048x39
            fakeram7_2048x39 u_ram (
                .clk    (clk),
                .ce_in  (bank_ce),
                .we_in  (ram_we),
                .addr_in(ram_word),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : g_128x64
            fakeram7_128x64 u_ram (
                .clk    (clk),
                .ce_in  (bank_ce),
                .we_in  (ram_we),
                .addr_in(ram_word),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : g_256x32
            fakeram7_256x32 u_ram (
                .clk    (clk),
                .ce_in  (bank_ce),
                .we_in  (ram_we),
                .addr_in(ram_word),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          5: begin : g_256x34
            fakeram7_256x34 u_ram (
                .clk    (clk),
                .ce_in  (bank_ce),
                .we_in  (ram_we),
                .addr_in(ram_word),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          6: begin : g_64x21
            fakeram7_64x21 u_ram (
                .clk    (clk),
                .ce_in  (bank_ce),
                .we_in  (ram_we),
                .addr_in(ram_word),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          7: begin : g_64x25
            fakeram7_64x25 u_ram (
                .clk    (clk),
                .ce_in  (bank_ce),
                .we_in  (ram_we),
                .addr_in(ram_word),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : g_64x28
            fakeram7_64x28 u_ram (
                .clk    (clk),
                .ce_in  (bank_ce),
                .we_in  (ram_we),
                .addr_in(ram_word),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end
  endgenerate

endmodule
