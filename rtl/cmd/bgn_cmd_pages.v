// Read pages, one RAM each, with the read ports of the fast path, the soft engine and the output path.
`include "bgn_size.vh"

module bgn_cmd_pages (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             gbx_wr_en,
    input  wire [     `BGN_SIZE_PAGE_W-1:0] gbx_wr_page,
    input  wire [      `BGN_SIZE_COL_W-1:0] gbx_wr_col,
    input  wire [   `BGN_SIZE_COL_BITS-1:0] gbx_wr_data,
    input  wire                             hdd_pg_rd_en,
    input  wire [`BGN_SIZE_PAGE_ADDR_W-1:0] hdd_pg_rd_addr,      // page x 36 + column
    output wire [   `BGN_SIZE_COL_BITS-1:0] cmd_pg_rd_data,
    input  wire                             sch_pg_rd_en,
    input  wire [   3*`BGN_SIZE_PAGE_W-1:0] sch_pg_rd_pages,     // {page B, page A, hard page}
    input  wire [      `BGN_SIZE_COL_W-1:0] sch_pg_rd_col,
    output wire [ 3*`BGN_SIZE_COL_BITS-1:0] cmd_sch_pg_rd_data,
    input  wire                             dma_pg_rd_en,
    input  wire [     `BGN_SIZE_PAGE_W-1:0] dma_pg_rd_page,
    input  wire [      `BGN_SIZE_COL_W-1:0] dma_pg_rd_col,
    output wire [   `BGN_SIZE_COL_BITS-1:0] cmd_dma_pg_rd_data,
    output wire [      `BGN_SIZE_PAGES-1:0] pg_hdd_hit,
    output wire [      `BGN_SIZE_PAGES-1:0] pg_sch_hit,
    output wire [      `BGN_SIZE_PAGES-1:0] pg_dma_hit
);

  `include "bgn_defs.vh"

  localparam integer COL_W = BGN_COL_BITS;

  // FAST-PATH ADDRESS
  // The fast path keeps its flat page address, so the page is found by
  // comparing against the page bases rather than by a divide. Page and
  // column are registered before they reach the RAMs, so the fast path's
  // read takes one cycle more than the other clients' reads.
  reg     [     BGN_PAGE_W-1:0] hdd_page;
  reg     [      BGN_COL_W-1:0] hdd_col;
  reg     [BGN_PAGE_ADDR_W-1:0] hdd_base;
  integer                       base_index;

  always @(*) begin
    hdd_page = {BGN_PAGE_W{1'b0}};
    for (base_index = 1; base_index < BGN_PAGES; base_index = base_index + 1) begin
      if ({23'd0, hdd_pg_rd_addr} >= base_index * BGN_NB_MAX) begin
        hdd_page = base_index[BGN_PAGE_W-1:0];
      end
    end
    hdd_base = {1'b0, hdd_page, 5'd0} + {4'd0, hdd_page, 2'd0};
    hdd_col  = hdd_pg_rd_addr[BGN_COL_W-1:0] - hdd_base[BGN_COL_W-1:0];
  end

  reg                  hdd_rd_q;
  reg [BGN_PAGE_W-1:0] hdd_rd_page_q;
  reg [ BGN_COL_W-1:0] hdd_rd_col_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdd_rd_q <= 1'b0;
    end else begin
      hdd_rd_q <= hdd_pg_rd_en;
    end
  end

  always @(posedge clk) begin
    if (hdd_pg_rd_en) begin
      hdd_rd_page_q <= hdd_page;
      hdd_rd_col_q  <= hdd_col;
    end
  end

  // CLIENT SELECT
  // Every page is read only by the client of the job that owns it, so the
  // client that names a page drives its address.
  wire [BGN_PAGE_W-1:0] sch_hard = sch_pg_rd_pages[0+:BGN_PAGE_W];
  wire [BGN_PAGE_W-1:0] sch_page_a = sch_pg_rd_pages[BGN_PAGE_W+:BGN_PAGE_W];
  wire [BGN_PAGE_W-1:0] sch_page_b = sch_pg_rd_pages[2*BGN_PAGE_W+:BGN_PAGE_W];

  wire [BGN_PAGES-1:0] hdd_hit = {{(BGN_PAGES - 1) {1'b0}}, hdd_rd_q} << hdd_rd_page_q;
  wire [BGN_PAGES-1:0] sch_hit = ({{(BGN_PAGES - 1) {1'b0}}, sch_pg_rd_en} << sch_hard)
      | ({{(BGN_PAGES - 1) {1'b0}}, sch_pg_rd_en} << sch_page_a)
      | ({{(BGN_PAGES - 1) {1'b0}}, sch_pg_rd_en} << sch_page_b);
  wire [BGN_PAGES-1:0] dma_hit = {{(BGN_PAGES - 1) {1'b0}}, dma_pg_rd_en} << dma_pg_rd_page;

  // PAGE RAMS
  wire [COL_W-1:0] page_data[0:BGN_PAGES-1];

  genvar page;
  generate
    for (page = 0; page < BGN_PAGES; page = page + 1) begin : g_page
      wire page_wr = gbx_wr_en && (gbx_wr_page == page);
      wire page_rd = hdd_hit[page] || sch_hit[page] || dma_hit[page];
      wire [BGN_COL_W-1:0] page_rd_col = hdd_hit[page] ? hdd_rd_col_q
          : sch_hit[page] ? sch_pg_rd_col : dma_pg_rd_col;

      bgn_ram_1r1w #(
          .WIDTH(COL_W),
          .DEPTH(BGN_NB_MAX),
          .ADDR_W(BGN_COL_W),
          .COLLISION_BUFFER(1'b0)
      ) u_page_ram (
          .clk        (clk),
          .ram_wr_en  (page_wr),
          .ram_wr_addr(gbx_wr_col),
          .ram_wr_data(gbx_wr_data),
          .ram_rd_en  (page_rd),
          .ram_rd_addr(page_rd_col),
          .ram_rd_data(page_data[page])
      );
    end
  endgenerate

  // READ DATA
  // Each client keeps the pages of its last read, so its data holds until it reads again.
  reg [BGN_PAGE_W-1:0] hdd_page_q;
  reg [BGN_PAGE_W-1:0] sch_hard_q;
  reg [BGN_PAGE_W-1:0] sch_page_a_q;
  reg [BGN_PAGE_W-1:0] sch_page_b_q;
  reg [BGN_PAGE_W-1:0] dma_page_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdd_page_q   <= {BGN_PAGE_W{1'b0}};
      sch_hard_q   <= {BGN_PAGE_W{1'b0}};
      sch_page_a_q <= {BGN_PAGE_W{1'b0}};
      sch_page_b_q <= {BGN_PAGE_W{1'b0}};
      dma_page_q   <= {BGN_PAGE_W{1'b0}};
    end else begin
      if (hdd_rd_q) begin
        hdd_page_q <= hdd_rd_page_q;
      end
      if (sch_pg_rd_en) begin
        sch_hard_q   <= sch_hard;
        sch_page_a_q <= sch_page_a;
        sch_page_b_q <= sch_page_b;
      end
      if (dma_pg_rd_en) begin
        dma_page_q <= dma_pg_rd_page;
      end
    end
  end

  assign cmd_pg_rd_data = page_data[hdd_page_q];
  assign cmd_sch_pg_rd_data = {
    page_data[sch_page_b_q], page_data[sch_page_a_q], page_data[sch_hard_q]
  };
  assign cmd_dma_pg_rd_data = page_data[dma_page_q];

  assign pg_hdd_hit = hdd_hit;
  assign pg_sch_hit = sch_hit;
  assign pg_dma_hit = dma_hit;

  wire pages_unused = ^{hdd_base[8:BGN_COL_W]};

endmodule
