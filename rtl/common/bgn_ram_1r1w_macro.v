// Tiling of a two-port RAM onto ASAP7 fakeregfile macros, for synthesis only.
module bgn_ram_1r1w_macro #(
    parameter integer WIDTH  = 64,
    parameter integer DEPTH  = 128,
    parameter integer ADDR_W = 7,
    parameter [0:0]   COLLISION_BUFFER = 1'b1
) (
    input  wire              clk,
    input  wire              ram_wr_en,
    input  wire [ADDR_W-1:0] ram_wr_addr,
    input  wire [ WIDTH-1:0] ram_wr_data,
    input  wire              ram_rd_en,
    input  wire [ADDR_W-1:0] ram_rd_addr,
    output wire [ WIDTH-1:0] ram_rd_data
);

  // MACRO CHOICE
  // Same rule as the one-port tiling, smallest footprint, then fewest macros
  localparam integer MACROS = 3;

  function automatic integer macro_depth;
    input integer m;
    begin
      case (m)
        0: macro_depth = 128;
        1: macro_depth = 64;
        default: macro_depth = 32;
      endcase
    end
  endfunction

  function automatic integer macro_width;
    input integer m;
    begin
      case (m)
        0: macro_width = 64;
        1: macro_width = 64;
        default: macro_width = 46;
      endcase
    end
  endfunction

  // Footprint with a 2 um placement halo, in units of 0.1 um2
  function automatic integer macro_area;
    input integer m;
    begin
      case (m)
        0: macro_area = 4647;
        1: macro_area = 3955;
        default: macro_area = 2097;
      endcase
    end
  endfunction

  `include "bgn_ram_tiling.vh"

  // COLLISION BUFFER
  // The library leaves a read of the word written at the same edge undefined.
  // Such a write is parked here while the read takes the old word from the
  // macros, and a later read of the parked word is served from the buffer.
  // The entry moves to the macros when the next colliding write takes its
  // place. The buffer is part of the array and is not reset, like the macro
  // contents, because any start value only stands for an unwritten word.
  // A RAM whose users never read and write one word in the same cycle leaves
  // it out, which takes the address compare off the macro write port.
  wire              macro_wr_en;
  wire [ADDR_W-1:0] macro_wr_addr;
  wire [ WIDTH-1:0] macro_wr_data;
  wire              macro_rd_en;
  wire              rd_hit;
  wire [ WIDTH-1:0] buf_rd_data;

  generate
    if (COLLISION_BUFFER) begin : g_buffer
      reg buf_valid_q;
      reg [ADDR_W-1:0] buf_addr_q;
      reg [WIDTH-1:0] buf_data_q;

      wire collide = ram_wr_en && ram_rd_en && (ram_wr_addr == ram_rd_addr);
      wire park = collide && !rd_hit;
      wire wr_hit = ram_wr_en && buf_valid_q && (ram_wr_addr == buf_addr_q);

      assign rd_hit = ram_rd_en && buf_valid_q && (ram_rd_addr == buf_addr_q);

      // A parked write pushes the old entry out to the macros. A direct write of
      // the buffered word leaves the entry stale.
      always @(posedge clk) begin
        if (park) begin
          buf_valid_q <= 1'b1;
          buf_addr_q  <= ram_wr_addr;
          buf_data_q  <= ram_wr_data;
        end else if (wr_hit) begin
          buf_valid_q <= 1'b0;
        end
      end

      assign macro_wr_en   = ram_wr_en && (!park || buf_valid_q);
      assign macro_wr_addr = park ? buf_addr_q : ram_wr_addr;
      assign macro_wr_data = park ? buf_data_q : ram_wr_data;
      assign buf_rd_data   = buf_data_q;
    end else begin : g_direct
      assign rd_hit        = 1'b0;
      assign macro_wr_en   = ram_wr_en;
      assign macro_wr_addr = ram_wr_addr;
      assign macro_wr_data = ram_wr_data;
      assign buf_rd_data   = {WIDTH{1'b0}};
    end
  endgenerate

  // MACRO REQUESTS
  assign macro_rd_en = ram_rd_en && !rd_hit;

  // ADDRESS SPLIT
  wire [EXT_ADDR_W-1:0] wr_addr_ext = {{(EXT_ADDR_W - ADDR_W) {1'b0}}, macro_wr_addr};
  wire [EXT_ADDR_W-1:0] rd_addr_ext = {{(EXT_ADDR_W - ADDR_W) {1'b0}}, ram_rd_addr};
  wire [BANK_W-1:0] wr_bank;
  wire [BANK_W-1:0] rd_bank;
  reg [BANK_W-1:0] rd_bank_q;
  reg rd_hit_q;
  wire [PAD_W-1:0] wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, macro_wr_data};
  wire [PAD_W-1:0] bank_rd_data[0:BANKS-1];

  generate
    if (BANKS > 1) begin : g_bank_sel
      assign wr_bank = wr_addr_ext[MACRO_ADDR_W+:BANK_W];
      assign rd_bank = rd_addr_ext[MACRO_ADDR_W+:BANK_W];
    end else begin : g_one_bank
      assign wr_bank = 1'b0;
      assign rd_bank = 1'b0;
    end
  endgenerate

  // READ DATA
  // The buffer changes only at a parked write, which always comes with a
  // read, so buffered read data holds until the next read as macro data does
  always @(posedge clk) begin
    if (ram_rd_en) begin
      rd_hit_q <= rd_hit;
    end
    if (macro_rd_en) begin
      rd_bank_q <= rd_bank;
    end
  end

  assign ram_rd_data = (COLLISION_BUFFER && rd_hit_q) ? buf_rd_data : bank_rd_data[rd_bank_q][WIDTH-1:0];

  // TILES
  genvar bank;
  genvar slice;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire bank_wen = macro_wr_en && (wr_bank == bank);
      wire bank_ren = macro_rd_en && (rd_bank == bank);

      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
        wire [MACRO_WIDTH-1:0] tile_wdata = wr_data_pad[slice*MACRO_WIDTH+:MACRO_WIDTH];
        wire [MACRO_WIDTH-1:0] tile_rdata;

        assign bank_rd_data[bank][slice*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        case (MACRO)
          0: begin : g_128x64
            fakeregfile_128x64 u_ram (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (bank_ren),
                .wen_in   (bank_wen),
                .raddr_in (rd_addr_ext[MACRO_ADDR_W-1:0]),
                .waddr_in (wr_addr_ext[MACRO_ADDR_W-1:0]),
                .wdata_in (tile_wdata),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rdata_out(tile_rdata)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_ram (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (bank_ren),
                .wen_in   (bank_wen),
                .raddr_in (rd_addr_ext[MACRO_ADDR_W-1:0]),
                .waddr_in (wr_addr_ext[MACRO_ADDR_W-1:0]),
                .wdata_in (tile_wdata),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rdata_out(tile_rdata)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_ram (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (bank_ren),
                .wen_in   (bank_wen),
                .raddr_in (rd_addr_ext[MACRO_ADDR_W-1:0]),
                .waddr_in (wr_addr_ext[MACRO_ADDR_W-1:0]),
                .wdata_in (tile_wdata),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rdata_out(tile_rdata)
            );
          end
        endcase
      end
    end
  endgenerate

endmodule
