// Bound checker of the register file: APB4 protocol and code table rules.
`include "bgn_size.vh"

module bgn_reg_chk (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            reg_psel,
    input logic                            reg_penable,
    input logic                            reg_pwrite,
    input logic [`BGN_SIZE_APB_ADDR_W-1:0] reg_paddr,
    input logic [`BGN_SIZE_APB_DATA_W-1:0] reg_pwdata,
    input logic [`BGN_SIZE_APB_STRB_W-1:0] reg_pstrb,
    input logic [`BGN_SIZE_APB_DATA_W-1:0] reg_prdata,
    input logic                            reg_pready,
    input logic                            reg_pslverr,
    input logic                            reg_abort_valid,
    input logic [    `BGN_SIZE_ITER_W-1:0] reg_hdd_max_iter,
    input logic [    `BGN_SIZE_ITER_W-1:0] reg_ems_max_iter,
    input logic [     `BGN_SIZE_CODES-1:0] reg_code_valid,
    input logic [     `BGN_SIZE_CODES-1:0] tbl_valid,
    input logic [     `BGN_SIZE_CODES-1:0] cmd_code_busy,
    input logic                            tbl_load_busy,
    input logic                            tbl_load_done,
    input logic                            tbl_entry_wr,
    input logic                            tbl_geom_wr,
    input logic [`BGN_SIZE_CODE_IDX_W-1:0] acc_code_q,
    input logic                            rsp_ready_q
);

  localparam int LOAD_CYCLES_MAX = 512;

  wire setup = reg_psel && !reg_penable;
  wire access = reg_psel && reg_penable;

  // MASTER SIDE
  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) reg_penable |-> reg_psel)
  else $error("PENABLE without PSEL");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access)
  else $error("setup phase not followed by an access phase");

  // The slave decides in the setup phase, so the request must hold into the access phase
  a_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> $stable(
      reg_paddr
  ) && $stable(
      reg_pwrite
  ) && (!reg_pwrite || ($stable(
      reg_pwdata
  ) && $stable(
      reg_pstrb
  ))))
  else $error("APB request changed between setup and access");

  // Write data and strobes matter only on writes
  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) access && !reg_pready |=> access && $stable(
      reg_paddr
  ) && $stable(
      reg_pwrite
  ))
  else $error("APB request changed during wait states");

  a_write_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && reg_pwrite && !reg_pready |=> $stable(
      reg_pwdata
  ) && $stable(
      reg_pstrb
  ))
  else $error("APB write data changed during wait states");

  a_read_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) access && !reg_pwrite |-> reg_pstrb == 4'd0)
  else $error("PSTRB set on a read");

  // SLAVE SIDE
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) reg_pready |-> access)
  else $error("PREADY outside an access phase");

  // The register file completes an access on its response register alone, so the response
  // must never be raised outside an access phase
  a_response_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_ready_q |-> reg_psel && reg_penable)
  else $error("response register set outside an access phase");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) reg_pslverr |-> reg_pready)
  else $error("PSLVERR without PREADY");

  a_refused_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_pready && (reg_pslverr || reg_pwrite) |-> reg_prdata == 32'd0)
  else $error("read data on a write or a refused read");

  // The testbench changes inputs only while the clock is high and evaluates them with
  // the falling edge, so a path from an input port to the response shows up as a change
  // with the clock low. The check waits for a first edge out of reset, because the
  // initial settling of the model also changes the response.
  logic response_armed;

  initial response_armed = 1'b0;

  always @(posedge clk) begin
    response_armed <= rst_n;
  end

  always @(reg_pready or reg_pslverr or reg_prdata) begin
    if (response_armed && rst_n && !clk) begin
      $error("APB response changed away from a rising clock edge");
    end
  end

  a_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && !reg_pready |-> ##[1:LOAD_CYCLES_MAX + 8] reg_pready || !access)
  else $error("access held longer than the loader bound");

  // STATE
  a_budgets_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_hdd_max_iter inside {[5'd1 : 5'd16]} && reg_ems_max_iter inside {[5'd1 : 5'd16]})
  else $error("iteration budget outside 1 to 16");

  a_valid_rises_by_loader :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && (tbl_valid & ~$past(
      tbl_valid
  )) != 8'd0 |-> $past(
      tbl_load_done
  ))
  else $error("VALID set without a load check");

  a_clear_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> ($past(
      tbl_valid
  ) & ~tbl_valid & $past(
      cmd_code_busy
  )) == 8'd0)
  else $error("VALID cleared while a job used the code");

  a_no_write_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tbl_entry_wr || tbl_geom_wr) |-> !tbl_valid[acc_code_q])
  else $error("code table written while VALID");

  a_load_stalls_apb :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_load_busy |-> access && !reg_pready)
  else $error("loader running outside a held access");

  a_valid_output :
  assert property (@(posedge clk) disable iff (!rst_n) (reg_code_valid & ~tbl_valid) == 8'd0)
  else $error("code shown VALID that is not");

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reg_abort_valid |=> !reg_abort_valid)
  else $error("abort pulse longer than a cycle");

endmodule

bind bgn_reg bgn_reg_chk u_bgn_reg_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .reg_psel        (reg_psel),
    .reg_penable     (reg_penable),
    .reg_pwrite      (reg_pwrite),
    .reg_paddr       (reg_paddr),
    .reg_pwdata      (reg_pwdata),
    .reg_pstrb       (reg_pstrb),
    .reg_prdata      (reg_prdata),
    .reg_pready      (reg_pready),
    .reg_pslverr     (reg_pslverr),
    .reg_abort_valid (reg_abort_valid),
    .reg_hdd_max_iter(reg_hdd_max_iter),
    .reg_ems_max_iter(reg_ems_max_iter),
    .reg_code_valid  (reg_code_valid),
    .tbl_valid       (tbl_valid),
    .cmd_code_busy   (cmd_code_busy),
    .tbl_load_busy   (tbl_load_busy),
    .tbl_load_done   (tbl_load_done),
    .tbl_entry_wr    (u_code.tbl_entry_wr),
    .tbl_geom_wr     (u_code.tbl_geom_wr),
    .acc_code_q      (acc_code_q),
    .rsp_ready_q     (rsp_ready_q)
);
