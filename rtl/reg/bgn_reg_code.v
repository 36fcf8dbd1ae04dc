// Code table: control and geometry per code, base matrix entries, loader and column read ports.
`include "bgn_size.vh"

module bgn_reg_code (
    input  wire                                clk,
    input  wire                                rst_n,
    // host access
    input  wire [    `BGN_SIZE_CODE_IDX_W-1:0] tbl_code,          // code of the access, for writes and the VALID clear
    input  wire [    `BGN_SIZE_CODE_IDX_W-1:0] tbl_rd_code,       // code in the setup phase, for reads and the load start
    input  wire                                tbl_rd_en,
    input  wire [         `BGN_SIZE_COL_W-1:0] tbl_rd_col,
    output wire [     `BGN_SIZE_COLDESC_W-1:0] tbl_rd_desc,
    input  wire                                tbl_entry_wr,
    input  wire                                tbl_entry_layer,
    input  wire [         `BGN_SIZE_COL_W-1:0] tbl_entry_col,
    input  wire [       `BGN_SIZE_ENTRY_W-1:0] tbl_entry_data,
    input  wire                                tbl_geom_wr,
    input  wire [        `BGN_SIZE_GEOM_W-1:0] tbl_geom_data,     // CODE_GEOM write value
    input  wire                                tbl_load_start,
    output wire                                tbl_load_busy,
    output wire                                tbl_load_done,
    output wire                                tbl_load_fail,
    input  wire                                tbl_valid_clear,
    input  wire [         `BGN_SIZE_CODES-1:0] tbl_valid_hold,    // codes whose VALID is hidden while a clear is checked
    output wire [         `BGN_SIZE_CODES-1:0] tbl_valid,
    output wire [         `BGN_SIZE_CODES-1:0] tbl_load_error,
    output wire [`BGN_SIZE_REASON_TABLE_W-1:0] tbl_reason,
    // geometry
    output wire [         `BGN_SIZE_CODES-1:0] reg_code_valid,
    output wire [     `BGN_SIZE_Z_TABLE_W-1:0] reg_code_z,
    output wire [    `BGN_SIZE_NB_TABLE_W-1:0] reg_code_nb,
    output wire [ `BGN_SIZE_START_TABLE_W-1:0] reg_code_start,
    // column read ports
    input  wire [    `BGN_SIZE_CODE_IDX_W-1:0] syn_col_code,
    input  wire [         `BGN_SIZE_COL_W-1:0] syn_col_idx,
    output wire [     `BGN_SIZE_COLDESC_W-1:0] reg_syn_col_desc,
    input  wire [    `BGN_SIZE_CODE_IDX_W-1:0] hdd_col_code,
    input  wire [         `BGN_SIZE_COL_W-1:0] hdd_col_idx,
    output wire [     `BGN_SIZE_COLDESC_W-1:0] reg_hdd_col_desc,
    input  wire [    `BGN_SIZE_CODE_IDX_W-1:0] enc_col_code,
    input  wire [         `BGN_SIZE_COL_W-1:0] enc_col_idx,
    output wire [     `BGN_SIZE_COLDESC_W-1:0] reg_enc_col_desc,
    input  wire [    `BGN_SIZE_CODE_IDX_W-1:0] sch_col_code,
    input  wire [         `BGN_SIZE_COL_W-1:0] sch_col_idx,
    output wire [     `BGN_SIZE_COLDESC_W-1:0] reg_sch_col_desc
);

  `include "bgn_defs.vh"

  localparam integer ROWS = BGN_CODES * BGN_NB_MAX;  // 288
  localparam integer ROW_W = 9;
  localparam integer CLIENTS = 4;
  localparam integer REASON_W = BGN_REASON_W;
  localparam [BGN_COL_W-1:0] NB_MAX = BGN_NB_MAX[BGN_COL_W-1:0];

  localparam integer CLIENT_SYN = 0;
  localparam integer CLIENT_HDD = 1;
  localparam integer CLIENT_ENC = 2;
  localparam integer CLIENT_SCH = 3;

  function automatic [ROW_W-1:0] row_of;
    input [BGN_CODE_IDX_W-1:0] code;
    input [BGN_COL_W-1:0] col;
    begin
      row_of = {1'b0, code, 5'd0} + {4'd0, code, 2'd0} + {3'd0, col};
    end
  endfunction

  // CONTROL AND GEOMETRY
  reg  [              BGN_CODES-1:0] code_valid_q;
  reg  [              BGN_CODES-1:0] code_error_q;
  reg  [     BGN_CODES*REASON_W-1:0] code_reason_q;
  reg  [      BGN_CODES*BGN_Z_W-1:0] code_z_q;
  reg  [     BGN_CODES*BGN_NB_W-1:0] code_nb_q;
  reg  [BGN_CODES*2*BGN_GROUP_W-1:0] code_start_q;
  reg  [         BGN_CODE_IDX_W-1:0] code_load_idx_q;

  wire                               ldr_rd_en;
  wire [              BGN_COL_W-1:0] ldr_rd_col;
  wire                               ldr_done;
  wire                               ldr_ok;
  wire [               REASON_W-1:0] ldr_reason;
  wire                               ldr_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_valid_q    <= {BGN_CODES{1'b0}};
      code_error_q    <= {BGN_CODES{1'b0}};
      code_reason_q   <= {(BGN_CODES * REASON_W) {1'b0}};
      code_z_q        <= {(BGN_CODES * BGN_Z_W) {1'b0}};
      code_nb_q       <= {(BGN_CODES * BGN_NB_W) {1'b0}};
      code_start_q    <= {(BGN_CODES * 2 * BGN_GROUP_W) {1'b0}};
      code_load_idx_q <= {BGN_CODE_IDX_W{1'b0}};
    end else begin
      if (tbl_geom_wr) begin
        code_z_q[tbl_code*BGN_Z_W+:BGN_Z_W] <= tbl_geom_data[BGN_GEOM_Z_LSB+:BGN_Z_W];
        code_nb_q[tbl_code*BGN_NB_W+:BGN_NB_W] <= tbl_geom_data[BGN_GEOM_NB_LSB+:BGN_NB_W];
        code_start_q[tbl_code*2*BGN_GROUP_W+:2*BGN_GROUP_W] <=
            tbl_geom_data[BGN_GEOM_START_LSB+:2*BGN_GROUP_W];
      end
      if (tbl_load_start) begin
        code_load_idx_q <= tbl_rd_code;
        code_error_q[tbl_rd_code] <= 1'b0;
        code_reason_q[tbl_rd_code*REASON_W+:REASON_W] <= {REASON_W{1'b0}};
      end
      if (ldr_done) begin
        code_valid_q[code_load_idx_q] <= ldr_ok;
        code_error_q[code_load_idx_q] <= !ldr_ok;
        code_reason_q[code_load_idx_q*REASON_W+:REASON_W] <= ldr_reason;
      end
      if (tbl_valid_clear) begin
        code_valid_q[tbl_code] <= 1'b0;
      end
    end
  end

  assign tbl_valid      = code_valid_q;
  assign tbl_load_error = code_error_q;
  assign tbl_reason     = code_reason_q;
  assign tbl_load_busy  = ldr_busy;
  assign tbl_load_done  = ldr_done;
  assign tbl_load_fail  = ldr_done && !ldr_ok;

  assign reg_code_valid = code_valid_q & ~tbl_valid_hold;
  assign reg_code_z     = code_z_q;
  assign reg_code_nb    = code_nb_q;
  assign reg_code_start = code_start_q;

  // LOADER
  wire [BGN_Z_W-1:0] ldr_z = code_z_q[code_load_idx_q*BGN_Z_W+:BGN_Z_W];
  wire [BGN_NB_W-1:0] ldr_nb = code_nb_q[code_load_idx_q*BGN_NB_W+:BGN_NB_W];
  wire [2*BGN_GROUP_W-1:0] ldr_start = code_start_q[code_load_idx_q*2*BGN_GROUP_W+:2*BGN_GROUP_W];
  reg ldr_start_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldr_start_q <= 1'b0;
    end else begin
      ldr_start_q <= tbl_load_start;
    end
  end

  bgn_reg_loader u_loader (
      .clk        (clk),
      .rst_n      (rst_n),
      .ldr_start  (ldr_start_q),
      .ldr_z      (ldr_z),
      .ldr_nb     (ldr_nb),
      .ldr_start0 (ldr_start[BGN_GROUP_W-1:0]),
      .ldr_start1 (ldr_start[2*BGN_GROUP_W-1:BGN_GROUP_W]),
      .ldr_rd_en  (ldr_rd_en),
      .ldr_rd_col (ldr_rd_col),
      .ldr_rd_desc(tbl_rd_desc),
      .ldr_done   (ldr_done),
      .ldr_ok     (ldr_ok),
      .ldr_reason (ldr_reason),
      .ldr_busy   (ldr_busy)
  );

  // ENTRY WRITE
  // An entry write replaces one layer of the row that the host port read in the cycle before.
  wire [ROW_W-1:0] tbl_wr_row = row_of(tbl_code, tbl_entry_col);
  wire [BGN_COLDESC_W-1:0] tbl_wr_desc = tbl_entry_layer ?
      {tbl_entry_data, tbl_rd_desc[BGN_ENTRY_W-1:0]} :
      {tbl_rd_desc[BGN_COLDESC_W-1:BGN_ENTRY_W], tbl_entry_data};

  // Entries never written since reset read as zero, so each row keeps a written flag per layer
  reg [1:0] code_written_q[0:ROWS-1];
  integer w;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (w = 0; w < ROWS; w = w + 1) begin
        code_written_q[w] <= 2'b00;
      end
    end else if (tbl_entry_wr) begin
      code_written_q[tbl_wr_row][tbl_entry_layer] <= 1'b1;
    end
  end

  // HOST COPY
  wire host_rd_en = ldr_rd_en || tbl_rd_en;
  wire [ROW_W-1:0] host_rd_row = ldr_rd_en ? row_of(
      code_load_idx_q, ldr_rd_col
  ) : row_of(
      tbl_rd_code, tbl_rd_col
  );
  wire [BGN_COLDESC_W-1:0] host_rd_raw;
  reg [1:0] host_written_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_written_q <= 2'b00;
    end else if (host_rd_en) begin
      host_written_q <= code_written_q[host_rd_row];
    end
  end

  // The bus reads only in a setup phase and writes only as its access completes, and the loader
  // reads only inside its own held access, so a read never meets a write
  bgn_ram_1r1w #(
      .WIDTH (BGN_COLDESC_W),
      .DEPTH (ROWS),
      .ADDR_W(ROW_W),
      .COLLISION_BUFFER(1'b0)
  ) u_host_ram (
      .clk        (clk),
      .ram_wr_en  (tbl_entry_wr),
      .ram_wr_addr(tbl_wr_row),
      .ram_wr_data(tbl_wr_desc),
      .ram_rd_en  (host_rd_en),
      .ram_rd_addr(host_rd_row),
      .ram_rd_data(host_rd_raw)
  );

  assign tbl_rd_desc = {
    host_rd_raw[BGN_COLDESC_W-1:BGN_ENTRY_W] & {BGN_ENTRY_W{host_written_q[1]}},
    host_rd_raw[BGN_ENTRY_W-1:0] & {BGN_ENTRY_W{host_written_q[0]}}
  };

  // CLIENT COPIES
  // One copy per client gives each its own read port. Entries of a VALID code never change,
  // so the copies need no ordering against the clients' reads. A read of column 36 or above
  // leaves the last descriptor on the port.
  wire [CLIENTS*BGN_CODE_IDX_W-1:0] client_code = {
    sch_col_code, enc_col_code, hdd_col_code, syn_col_code
  };
  wire [CLIENTS*BGN_COL_W-1:0] client_idx = {sch_col_idx, enc_col_idx, hdd_col_idx, syn_col_idx};
  wire [CLIENTS*BGN_COLDESC_W-1:0] client_desc;

  genvar g;
  generate
    for (g = 0; g < CLIENTS; g = g + 1) begin : g_client
      wire [BGN_COL_W-1:0] client_col = client_idx[g*BGN_COL_W+:BGN_COL_W];
      wire [ROW_W-1:0] client_row = row_of(
          client_code[g*BGN_CODE_IDX_W+:BGN_CODE_IDX_W], client_col
      );

      // An idle client may leave any column index on its port, so only real columns are read.
      // The read also skips a row that the host writes in that cycle, which only an idle
      // client can name, so the copy needs no collision buffer.
      wire client_rd = (client_col < NB_MAX) && !(tbl_entry_wr && (client_row == tbl_wr_row));
      wire [BGN_COLDESC_W-1:0] client_raw;
      reg [1:0] client_written_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          client_written_q <= 2'b00;
        end else if (client_rd) begin
          client_written_q <= code_written_q[client_row];
        end
      end

      bgn_ram_1r1w #(
          .WIDTH (BGN_COLDESC_W),
          .DEPTH (ROWS),
          .ADDR_W(ROW_W),
          .COLLISION_BUFFER(1'b0)
      ) u_client_ram (
          .clk        (clk),
          .ram_wr_en  (tbl_entry_wr),
          .ram_wr_addr(tbl_wr_row),
          .ram_wr_data(tbl_wr_desc),
          .ram_rd_en  (client_rd),
          .ram_rd_addr(client_row),
          .ram_rd_data(client_raw)
      );

      assign client_desc[g*BGN_COLDESC_W+:BGN_COLDESC_W] = {
        client_raw[BGN_COLDESC_W-1:BGN_ENTRY_W] & {BGN_ENTRY_W{client_written_q[1]}},
        client_raw[BGN_ENTRY_W-1:0] & {BGN_ENTRY_W{client_written_q[0]}}
      };
    end
  endgenerate

  assign reg_syn_col_desc = client_desc[CLIENT_SYN*BGN_COLDESC_W+:BGN_COLDESC_W];
  assign reg_hdd_col_desc = client_desc[CLIENT_HDD*BGN_COLDESC_W+:BGN_COLDESC_W];
  assign reg_enc_col_desc = client_desc[CLIENT_ENC*BGN_COLDESC_W+:BGN_COLDESC_W];
  assign reg_sch_col_desc = client_desc[CLIENT_SCH*BGN_COLDESC_W+:BGN_COLDESC_W];

  wire tbl_unused = ^tbl_geom_data[BGN_GEOM_START_LSB-1:BGN_GEOM_NB_LSB+BGN_NB_W];

endmodule
