// Parity packer: the data tail, p0 and p1 cut into 256-bit stream beats.
`include "bgn_size.vh"

module bgn_enc_pack (
    input  wire                          clk,
    input  wire                          rst_n,
    // parity held by the solver until the last beat is taken
    input  wire                          solve_valid,
    output wire                          pack_release,
    input  wire [`BGN_SIZE_COL_BITS-1:0] solve_p0,
    input  wire [`BGN_SIZE_COL_BITS-1:0] solve_p1,
    input  wire [     `BGN_SIZE_Z_W-1:0] solve_z,
    input  wire                          solve_err,
    input  wire [   `BGN_SIZE_ENC_W-1:0] solve_tail,
    input  wire [                   7:0] solve_tail_bits,
    // stream beats
    output wire                          pack_valid,
    input  wire                          pack_ready,
    output wire [   `BGN_SIZE_ENC_W-1:0] pack_data,
    output wire                          pack_last,
    output wire                          pack_err
);

  `include "bgn_defs.vh"

  localparam integer BEAT_W = BGN_ENC_W;
  localparam integer COL_W = BGN_COL_BITS;
  localparam integer FILL_W = 9;  // bits already in the beat, 0..256
  localparam integer COUNT_W = $clog2(COL_W + 1);
  // Bit position in a parity column, kept wider than the beat fill for narrow columns
  localparam integer POS_W = (COUNT_W > FILL_W) ? COUNT_W : FILL_W + 1;

  reg started_q;
  reg src_q;  // 0: p0, 1: p1
  reg [POS_W-1:0] pos_q;
  reg [FILL_W-1:0] fill_q;
  reg [BEAT_W-1:0] acc_q;

  wire [POS_W-1:0] z_wide = {{(POS_W - BGN_Z_W) {1'b0}}, solve_z};
  wire [POS_W-1:0] col_bits = (z_wide << 2) + (z_wide << 1);
  wire [POS_W-1:0] avail = col_bits - pos_q;
  wire [FILL_W-1:0] space = 9'd256 - fill_q;
  wire [POS_W-1:0] space_wide = {{(POS_W - FILL_W) {1'b0}}, space};

  // WINDOW
  wire [COL_W-1:0] source = src_q ? solve_p1 : solve_p0;
  wire [COL_W-1:0] source_shifted = source >> pos_q;
  wire [BEAT_W-1:0] window;
  wire [BEAT_W-1:0] p1_low;
  wire [BEAT_W-1:0] beat_main = acc_q | (window << fill_q);

  // A parity column narrower than a beat is widened with zeros
  generate
    if (COL_W >= BEAT_W) begin : g_wide_col
      assign window = source_shifted[BEAT_W-1:0];
      assign p1_low = solve_p1[BEAT_W-1:0];
    end else begin : g_narrow_col
      assign window = {{(BEAT_W - COL_W) {1'b0}}, source_shifted};
      assign p1_low = {{(BEAT_W - COL_W) {1'b0}}, solve_p1};
    end
  endgenerate

  // When p0 ends inside a beat, the beat is topped up with the start of p1
  wire p0_short = !src_q && (avail < space_wide);
  wire [FILL_W-1:0] p1_start = fill_q + avail[FILL_W-1:0];
  wire [FILL_W-1:0] p1_taken = space - avail[FILL_W-1:0];
  wire [BEAT_W-1:0] p1_head = p1_low << p1_start;
  wire [BEAT_W-1:0] beat = p0_short ? beat_main | p1_head : beat_main;
  wire              beat_final = src_q ? (avail <= space_wide) :
      (p0_short && col_bits <= {{(POS_W - FILL_W) {1'b0}}, p1_taken});

  wire beat_fire = pack_valid && pack_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      src_q     <= 1'b0;
      pos_q     <= {POS_W{1'b0}};
      fill_q    <= {FILL_W{1'b0}};
    end else if (!started_q) begin
      if (solve_valid) begin
        started_q <= 1'b1;
        src_q     <= 1'b0;
        pos_q     <= {POS_W{1'b0}};
        fill_q    <= {1'b0, solve_tail_bits};
      end
    end else if (beat_fire) begin
      fill_q <= {FILL_W{1'b0}};
      if (beat_final) begin
        started_q <= 1'b0;
      end else if (p0_short) begin
        src_q <= 1'b1;
        pos_q <= {{(POS_W - FILL_W) {1'b0}}, p1_taken};
      end else if (!src_q && avail == space_wide) begin
        src_q <= 1'b1;
        pos_q <= {POS_W{1'b0}};
      end else begin
        pos_q <= pos_q + space_wide;
      end
    end
  end

  always @(posedge clk) begin
    if (!started_q) begin
      acc_q <= solve_tail;
    end else if (beat_fire) begin
      acc_q <= {BEAT_W{1'b0}};
    end
  end

  assign pack_valid   = started_q;
  assign pack_data    = beat;
  assign pack_last    = beat_final;
  assign pack_err     = solve_err;
  assign pack_release = beat_fire && beat_final;

endmodule
