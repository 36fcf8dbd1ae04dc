// CRC-32C update over 1 to 32 bytes of a 256-bit beat, reflected, no inversion.
module bgn_crc32c_256 (
    input  wire [ 31:0] crc_in,
    input  wire [255:0] crc_data,
    input  wire [  5:0] crc_bytes,
    output wire [ 31:0] crc_out
);

  localparam integer CRC_W = 32;
  localparam integer DATA_W = 256;
  localparam integer BEAT_BYTES = 32;
  localparam integer EXT_W = DATA_W + CRC_W;
  localparam [CRC_W-1:0] CRC_POLY_REFL = 32'h82F63B78;

  // Response of the CRC register, started at zero, to each single data bit of
  // a full beat. Row i holds the data bits that feed CRC bit i.
  function automatic [CRC_W*DATA_W-1:0] beat_matrix;
    input integer unused;
    reg [CRC_W-1:0] state;
    integer bit_index;
    integer step;
    integer row;
    begin
      beat_matrix = {(CRC_W * DATA_W) {1'b0}};
      for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin
        state = {CRC_W{1'b0}};
        for (step = bit_index; step < DATA_W; step = step + 1) begin
          if (state[0] ^ (step == bit_index)) begin
            state = (state >> 1) ^ CRC_POLY_REFL;
          end else begin
            state = state >> 1;
          end
        end
        for (row = 0; row < CRC_W; row = row + 1) begin
          beat_matrix[row*DATA_W+bit_index] = state[row];
        end
      end
    end
  endfunction

  localparam [CRC_W*DATA_W-1:0] BEAT_MATRIX = beat_matrix(0);

  // ALIGN TO THE END OF THE BEAT
  // Leading zero bytes leave a zero CRC register unchanged, so the valid bytes
  // are moved to the top of the beat with the old CRC folded into the first
  // four of them. For fewer than four bytes the rest of the old CRC spills
  // past the beat and is added after the matrix, shifted as the register would.
  reg [DATA_W-1:0] crc_mask;
  integer byte_index;

  always @(*) begin
    for (byte_index = 0; byte_index < BEAT_BYTES; byte_index = byte_index + 1) begin
      crc_mask[byte_index*8+:8] = {8{crc_bytes > byte_index[5:0]}};
    end
  end

  wire [EXT_W-1:0] crc_folded = {{CRC_W{1'b0}}, crc_data & crc_mask} ^ {{DATA_W{1'b0}}, crc_in};
  wire [      5:0] crc_pad_bytes = 6'd32 - crc_bytes;
  wire [EXT_W-1:0] crc_aligned = crc_folded << {crc_pad_bytes, 3'b000};

  // MATRIX
  genvar row;
  generate
    for (row = 0; row < CRC_W; row = row + 1) begin : g_row
      assign crc_out[row] = ^(crc_aligned[DATA_W-1:0] & BEAT_MATRIX[row*DATA_W+:DATA_W])
          ^ crc_aligned[DATA_W+row];
    end
  endgenerate

endmodule
