// Test harness for the shared primitives, driven from tb_common.cpp.
module tb_common (
    input wire clk,
    input wire rst_n,

    // GF(64)
    input  wire [5:0] gf_a,
    input  wire [5:0] gf_b,
    output wire [5:0] gf_p,
    output wire [5:0] gf_inv,

    // COLUMN DATAPATH
    input  wire [1151:0] col_in,
    input  wire [   5:0] col_coef,
    input  wire [   7:0] col_z,
    input  wire [   7:0] col_shift,
    input  wire [   7:0] col_base,
    output wire [1151:0] col_scaled,
    output wire [1151:0] col_rotated,
    output wire [  95:0] col_window,

    // CRC
    input  wire [ 31:0] crc_in,
    input  wire [255:0] crc_data,
    input  wire [  5:0] crc_bytes,
    output wire [ 31:0] crc_out,

    // COLUMN ACCUMULATOR
    input  wire          acc_clear,
    input  wire          acc_valid,
    input  wire [1151:0] acc_col,
    input  wire [  29:0] acc_desc,
    input  wire [   7:0] acc_z,
    output wire [1151:0] acc_syn0,
    output wire [1151:0] acc_syn1,

    // FIFO, 4 x 16
    input  wire        fa_in_valid,
    output wire        fa_in_ready,
    input  wire [15:0] fa_in_data,
    output wire        fa_out_valid,
    input  wire        fa_out_ready,
    output wire [15:0] fa_out_data,
    output wire [ 2:0] fa_count,

    // FIFO, 16 x 8
    input  wire       fb_in_valid,
    output wire       fb_in_ready,
    input  wire [7:0] fb_in_data,
    output wire       fb_out_valid,
    input  wire       fb_out_ready,
    output wire [7:0] fb_out_data,
    output wire [4:0] fb_count,

    // ONE-PORT RAM, 48 x 40
    input  wire        sp_ce,
    input  wire        sp_we,
    input  wire [ 5:0] sp_addr,
    input  wire [39:0] sp_wdata,
    output wire [39:0] sp_rdata,

    // TWO-PORT RAM, 32 x 24
    input  wire        tp_wr_en,
    input  wire [ 4:0] tp_wr_addr,
    input  wire [23:0] tp_wr_data,
    input  wire        tp_rd_en,
    input  wire [ 4:0] tp_rd_addr,
    output wire [23:0] tp_rd_data,

    // RESET SYNCHRONIZER AND CLOCK GATE
    input  wire rs_in,
    output wire rs_out,
    input  wire cg_en,
    input  wire cg_test_en,
    output wire cg_gclk
);

  bgn_gf_mul u_gf_mul (
      .gf_a(gf_a),
      .gf_b(gf_b),
      .gf_p(gf_p)
  );

  bgn_gf_inv u_gf_inv (
      .gf_a  (gf_a),
      .gf_inv(gf_inv)
  );

  bgn_gf_mul_col u_gf_mul_col (
      .gf_col_in (col_in),
      .gf_coef   (col_coef),
      .gf_col_out(col_scaled)
  );

  bgn_rot_col u_rot_col (
      .rot_in   (col_in),
      .rot_z    (col_z),
      .rot_shift(col_shift),
      .rot_out  (col_rotated)
  );

  bgn_rot_win16 u_rot_win16 (
      .win_col (col_in),
      .win_z   (col_z),
      .win_base(col_base),
      .win_out (col_window)
  );

  bgn_crc32c_256 u_crc (
      .crc_in   (crc_in),
      .crc_data (crc_data),
      .crc_bytes(crc_bytes),
      .crc_out  (crc_out)
  );

  bgn_col_acc u_col_acc (
      .clk      (clk),
      .rst_n    (rst_n),
      .acc_clear(acc_clear),
      .acc_valid(acc_valid),
      .acc_col  (acc_col),
      .acc_desc (acc_desc),
      .acc_z    (acc_z),
      .acc_syn0 (acc_syn0),
      .acc_syn1 (acc_syn1)
  );

  bgn_fifo #(
      .WIDTH (16),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_fifo_a (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (fa_in_valid),
      .fifo_in_ready (fa_in_ready),
      .fifo_in_data  (fa_in_data),
      .fifo_out_valid(fa_out_valid),
      .fifo_out_ready(fa_out_ready),
      .fifo_out_data (fa_out_data),
      .fifo_count    (fa_count)
  );

  bgn_fifo #(
      .WIDTH (8),
      .DEPTH (16),
      .ADDR_W(4)
  ) u_fifo_b (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (fb_in_valid),
      .fifo_in_ready (fb_in_ready),
      .fifo_in_data  (fb_in_data),
      .fifo_out_valid(fb_out_valid),
      .fifo_out_ready(fb_out_ready),
      .fifo_out_data (fb_out_data),
      .fifo_count    (fb_count)
  );

  bgn_ram_1p #(
      .WIDTH (40),
      .DEPTH (48),
      .ADDR_W(6)
  ) u_ram_1p (
      .clk      (clk),
      .ram_ce   (sp_ce),
      .ram_we   (sp_we),
      .ram_addr (sp_addr),
      .ram_wdata(sp_wdata),
      .ram_rdata(sp_rdata)
  );

  bgn_ram_1r1w #(
      .WIDTH (24),
      .DEPTH (32),
      .ADDR_W(5)
  ) u_ram_1r1w (
      .clk        (clk),
      .ram_wr_en  (tp_wr_en),
      .ram_wr_addr(tp_wr_addr),
      .ram_wr_data(tp_wr_data),
      .ram_rd_en  (tp_rd_en),
      .ram_rd_addr(tp_rd_addr),
      .ram_rd_data(tp_rd_data)
  );

  bgn_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rs_in),
      .rst_n_out(rs_out)
  );

  bgn_clk_gate u_clk_gate (
      .clk       (clk),
      .cg_en     (cg_en),
      .cg_test_en(cg_test_en),
      .cg_gclk   (cg_gclk)
  );

endmodule
