// Demapper: bit LLRs from the die table, then the 16 best symbols and the floor.
module bgn_llr #(
    parameter integer USER_W = 8
) (
    clk,
    rst_n,
    llr_cfg_load,
    llr_cfg_table,
    llr_in_valid,
    llr_in_soft,
    llr_in_bits,
    llr_in_user,
    llr_out_valid,
    llr_out_msg,
    llr_out_floor,
    llr_out_user
);

  `include "bgn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire llr_cfg_load;
  input wire [BGN_LLR_ENTRIES*BGN_LLR_W-1:0] llr_cfg_table;
  input wire llr_in_valid;
  input wire llr_in_soft;
  input wire [16*18-1:0] llr_in_bits;
  input wire [USER_W-1:0] llr_in_user;
  output wire llr_out_valid;
  output wire [BGN_LANES*BGN_MSG_W-1:0] llr_out_msg;
  output wire [BGN_LANES*BGN_COST_W-1:0] llr_out_floor;
  output wire [USER_W-1:0] llr_out_user;

  // Symbols presented in cycle t leave in cycle t + LLR_LATENCY
  localparam integer LLR_LATENCY = 3;
  localparam integer SYMS = BGN_LANES;
  localparam integer BITS = BGN_GF_BITS;
  localparam integer IN_W = 3 * BITS;  // {soft B, soft A, hard}
  localparam integer MAG_W = BGN_LLR_W - 1;
  localparam integer LEVEL_W = 4;
  localparam [LEVEL_W-1:0] HARD_ENTRY = 4'd8;

  // DIE TABLE
  // Entries are kept as sign and magnitude. A raw -32 reads as -31.
  reg     [BGN_LLR_ENTRIES-1:0] llr_sign_q;
  reg     [          MAG_W-1:0] llr_mag_q  [0:BGN_LLR_ENTRIES-1];
  integer                       e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_sign_q <= {BGN_LLR_ENTRIES{1'b0}};
      for (e = 0; e < BGN_LLR_ENTRIES; e = e + 1) begin
        llr_mag_q[e] <= {MAG_W{1'b0}};
      end
    end else if (llr_cfg_load) begin
      for (e = 0; e < BGN_LLR_ENTRIES; e = e + 1) begin
        llr_sign_q[e] <= llr_cfg_table[e*BGN_LLR_W+MAG_W];
        if (llr_cfg_table[e*BGN_LLR_W+:BGN_LLR_W] == {1'b1, {MAG_W{1'b0}}}) begin
          llr_mag_q[e] <= {MAG_W{1'b1}};
        end else if (llr_cfg_table[e*BGN_LLR_W+MAG_W]) begin
          llr_mag_q[e] <= ~llr_cfg_table[e*BGN_LLR_W+:MAG_W] + 1'b1;
        end else begin
          llr_mag_q[e] <= llr_cfg_table[e*BGN_LLR_W+:MAG_W];
        end
      end
    end
  end

  // CONTROL PIPELINE
  reg     [LLR_LATENCY-1:0] llr_valid_q;
  reg     [     USER_W-1:0] llr_user_q  [0:LLR_LATENCY-1];
  integer                   s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_valid_q <= {LLR_LATENCY{1'b0}};
    end else begin
      llr_valid_q <= {llr_valid_q[LLR_LATENCY-2:0], llr_in_valid};
    end
  end

  always @(posedge clk) begin
    llr_user_q[0] <= llr_in_user;
    for (s = 1; s < LLR_LATENCY; s = s + 1) begin
      llr_user_q[s] <= llr_user_q[s-1];
    end
  end

  assign llr_out_valid = llr_valid_q[LLR_LATENCY-1];
  assign llr_out_user  = llr_user_q[LLR_LATENCY-1];

  // PER SYMBOL
  genvar sym;
  genvar b;
  generate
    for (sym = 0; sym < SYMS; sym = sym + 1) begin : g_sym
      wire [      IN_W-1:0] bits = llr_in_bits[sym*IN_W+:IN_W];
      wire [      BITS-1:0] hard;
      wire [BITS*MAG_W-1:0] mag;

      // Level per bit: {hard, soft A, soft B} for soft jobs, 8 + hard otherwise
      for (b = 0; b < BITS; b = b + 1) begin : g_bit
        wire [LEVEL_W-1:0] level = llr_in_soft ?
            {1'b0, bits[b], bits[BITS+b], bits[2*BITS+b]} : (HARD_ENTRY + {3'b000, bits[b]});

        assign hard[b] = llr_sign_q[level];
        assign mag[b*MAG_W+:MAG_W] = llr_mag_q[level];
      end

      bgn_llr_sym u_sym (
          .clk      (clk),
          .sym_hard (hard),
          .sym_mag  (mag),
          .sym_msg  (llr_out_msg[sym*BGN_MSG_W+:BGN_MSG_W]),
          .sym_floor(llr_out_floor[sym*BGN_COST_W+:BGN_COST_W])
      );
    end
  endgenerate

endmodule
