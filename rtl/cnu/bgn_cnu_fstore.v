// Forward message store, one bank per entry index with write-through reads.
module bgn_cnu_fstore #(
    parameter integer WRITERS = 16,
    parameter integer READERS = 20,
    parameter integer DEPTH   = 64,
    parameter integer ADDR_W  = 6
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [       WRITERS-1:0] fs_wr_valid,
    input  wire [     4*WRITERS-1:0] fs_wr_idx,
    input  wire [    13*WRITERS-1:0] fs_wr_ent,
    input  wire [ADDR_W*WRITERS-1:0] fs_wr_addr,
    input  wire [       READERS-1:0] fs_rd_en,
    input  wire [     4*READERS-1:0] fs_rd_idx,
    input  wire [ADDR_W*READERS-1:0] fs_rd_addr,
    output wire [             207:0] fs_rd_data
);

  `undef BGN_DEFS_VH
  // verilator lint_off UNUSEDPARAM
  // verilator lint_off WIDTHEXPAND
  `include "bgn_defs.vh"
  // verilator lint_on WIDTHEXPAND
  // verilator lint_on UNUSEDPARAM

  localparam integer ENT_W = BGN_ENTRY_MSG_W;
  localparam integer IDX_W = BGN_NM_W;

  genvar e;
  generate
    for (e = 0; e < BGN_NM; e = e + 1) begin : g_bank
      // PORT SELECT
      // Writers produce entry e in distinct cycles, and so do readers, so at
      // most one term of each OR below is active.
      reg                  bank_wr_en;
      reg     [ ENT_W-1:0] bank_wr_data;
      reg     [ADDR_W-1:0] bank_wr_addr;
      reg                  bank_rd_en;
      reg     [ADDR_W-1:0] bank_rd_addr;
      integer              w;
      integer              r;

      always @(*) begin
        bank_wr_en   = 1'b0;
        bank_wr_data = {ENT_W{1'b0}};
        bank_wr_addr = {ADDR_W{1'b0}};
        for (w = 0; w < WRITERS; w = w + 1) begin
          if (fs_wr_valid[w] && fs_wr_idx[w*IDX_W+:IDX_W] == e) begin
            bank_wr_en   = 1'b1;
            bank_wr_data = bank_wr_data | fs_wr_ent[w*ENT_W+:ENT_W];
            bank_wr_addr = bank_wr_addr | fs_wr_addr[w*ADDR_W+:ADDR_W];
          end
        end
      end

      always @(*) begin
        bank_rd_en   = 1'b0;
        bank_rd_addr = {ADDR_W{1'b0}};
        for (r = 0; r < READERS; r = r + 1) begin
          if (fs_rd_en[r] && fs_rd_idx[r*IDX_W+:IDX_W] == e) begin
            bank_rd_en   = 1'b1;
            bank_rd_addr = bank_rd_addr | fs_rd_addr[r*ADDR_W+:ADDR_W];
          end
        end
      end

      // BANK
      wire [ENT_W-1:0] bank_ram_data;

      bgn_ram_1r1w #(
          .WIDTH (ENT_W),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_bank (
          .clk        (clk),
          .ram_wr_en  (bank_wr_en),
          .ram_wr_addr(bank_wr_addr),
          .ram_wr_data(bank_wr_data),
          .ram_rd_en  (bank_rd_en),
          .ram_rd_addr(bank_rd_addr),
          .ram_rd_data(bank_ram_data)
      );

      // WRITE-THROUGH
      // The first merge of a check can read an entry in the cycle it is
      // written, so the write data is forwarded to that read.
      reg             bank_fwd_q;
      reg [ENT_W-1:0] bank_fwd_data_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_fwd_q <= 1'b0;
        end else if (bank_rd_en) begin
          bank_fwd_q <= bank_wr_en && (bank_wr_addr == bank_rd_addr);
        end
      end

      always @(posedge clk) begin
        if (bank_rd_en && bank_wr_en) begin
          bank_fwd_data_q <= bank_wr_data;
        end
      end

      assign fs_rd_data[e*ENT_W+:ENT_W] = bank_fwd_q ? bank_fwd_data_q : bank_ram_data;
    end
  endgenerate

endmodule
