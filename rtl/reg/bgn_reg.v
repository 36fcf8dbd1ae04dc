// APB4 register file of the instance: control, interrupts, statistics, code table and LLR tables.
`include "bgn_size.vh"

module bgn_reg (
    input  wire                               clk,
    input  wire                               rst_n,
    // APB4 slave
    input  wire                               reg_psel,
    input  wire                               reg_penable,
    input  wire                               reg_pwrite,
    input  wire [   `BGN_SIZE_APB_ADDR_W-1:0] reg_paddr,
    input  wire [   `BGN_SIZE_APB_DATA_W-1:0] reg_pwdata,
    input  wire [   `BGN_SIZE_APB_STRB_W-1:0] reg_pstrb,
    input  wire [                        2:0] reg_pprot,
    output wire [   `BGN_SIZE_APB_DATA_W-1:0] reg_prdata,
    output wire                               reg_pready,
    output wire                               reg_pslverr,
    // control outputs
    output wire                               reg_esd,
    output wire                               reg_fallback_en,
    output wire [       `BGN_SIZE_ITER_W-1:0] reg_hdd_max_iter,
    output wire [       `BGN_SIZE_ITER_W-1:0] reg_ems_max_iter,
    output wire [`BGN_SIZE_CYCLE_LIMIT_W-1:0] reg_cycle_limit,
    output wire [     `BGN_SIZE_ZCOUNT_W-1:0] reg_erased_thr,
    output wire                               reg_abort_valid,
    output wire [        `BGN_SIZE_TAG_W-1:0] reg_abort_tag,
    output wire                               reg_irq,
    // code geometry
    output wire [        `BGN_SIZE_CODES-1:0] reg_code_valid,
    output wire [    `BGN_SIZE_Z_TABLE_W-1:0] reg_code_z,
    output wire [   `BGN_SIZE_NB_TABLE_W-1:0] reg_code_nb,
    output wire [`BGN_SIZE_START_TABLE_W-1:0] reg_code_start,
    // column read ports
    input  wire [   `BGN_SIZE_CODE_IDX_W-1:0] syn_col_code,
    input  wire [        `BGN_SIZE_COL_W-1:0] syn_col_idx,
    output wire [    `BGN_SIZE_COLDESC_W-1:0] reg_syn_col_desc,
    input  wire [   `BGN_SIZE_CODE_IDX_W-1:0] hdd_col_code,
    input  wire [        `BGN_SIZE_COL_W-1:0] hdd_col_idx,
    output wire [    `BGN_SIZE_COLDESC_W-1:0] reg_hdd_col_desc,
    input  wire [   `BGN_SIZE_CODE_IDX_W-1:0] enc_col_code,
    input  wire [        `BGN_SIZE_COL_W-1:0] enc_col_idx,
    output wire [    `BGN_SIZE_COLDESC_W-1:0] reg_enc_col_desc,
    input  wire [   `BGN_SIZE_CODE_IDX_W-1:0] sch_col_code,
    input  wire [        `BGN_SIZE_COL_W-1:0] sch_col_idx,
    output wire [    `BGN_SIZE_COLDESC_W-1:0] reg_sch_col_desc,
    // LLR table port
    input  wire [        `BGN_SIZE_DIE_W-1:0] llr_die,
    output wire [  `BGN_SIZE_LLR_TABLE_W-1:0] reg_llr_table,
    // status and events
    input  wire [        `BGN_SIZE_CODES-1:0] cmd_code_busy,
    input  wire                               cmd_cpl_pending,
    input  wire [          `BGN_SIZE_TAG_W:0] cmd_active_tags,
    input  wire [         `BGN_SIZE_PAGE_W:0] cmd_free_pages,
    input  wire                               pwr_stopped,
    input  wire                               cmd_cpl_fire,
    input  wire [        `BGN_SIZE_CPL_W-1:0] cmd_cpl_data,
    input  wire                               cmd_dup_tag,
    input  wire [  `BGN_SIZE_ABORT_IGN_W-1:0] cmd_ignored_aborts,
    input  wire                               pwr_soft_en_s1
);

  `include "bgn_defs.vh"

  localparam integer DATA_W = BGN_APB_DATA_W;
  localparam integer IRQ_BITS = 4;

  // ADDRESS CLASSES
  localparam integer CLS_W = 5;
  localparam [CLS_W-1:0] CLS_NONE = 5'd0;
  localparam [CLS_W-1:0] CLS_ID = 5'd1;
  localparam [CLS_W-1:0] CLS_CTRL = 5'd2;
  localparam [CLS_W-1:0] CLS_HDD_ITER = 5'd3;
  localparam [CLS_W-1:0] CLS_EMS_ITER = 5'd4;
  localparam [CLS_W-1:0] CLS_CYCLE_LIMIT = 5'd5;
  localparam [CLS_W-1:0] CLS_ERASED_THR = 5'd6;
  localparam [CLS_W-1:0] CLS_ABORT = 5'd7;
  localparam [CLS_W-1:0] CLS_STATUS = 5'd8;
  localparam [CLS_W-1:0] CLS_IRQ_STATUS = 5'd9;
  localparam [CLS_W-1:0] CLS_IRQ_ENABLE = 5'd10;
  localparam [CLS_W-1:0] CLS_STAT = 5'd11;
  localparam [CLS_W-1:0] CLS_CODE_CTRL = 5'd12;
  localparam [CLS_W-1:0] CLS_CODE_GEOM = 5'd13;
  localparam [CLS_W-1:0] CLS_CODE_ENTRY = 5'd14;
  localparam [CLS_W-1:0] CLS_LLR = 5'd15;
  localparam [CLS_W-1:0] CLS_VERSION = 5'd16;

  localparam [15:0] CODE_END = BGN_REG_CODE_BASE + 16'h2000;
  localparam [15:0] LLR_END = BGN_REG_LLR_BASE + 16'h0400;
  localparam [9:0] CODE_CTRL_OFS = 10'h000;
  localparam [9:0] CODE_GEOM_OFS = 10'h004;

  localparam [5:0] STATUSES = BGN_STATUSES[5:0];
  localparam [5:0] STAT_FAST_ITER = BGN_STAT_FAST_ITER[5:0];
  localparam [5:0] STATS = BGN_STATS[5:0];
  localparam [5:0] NB_MAX = BGN_NB_MAX[5:0];
  localparam [3:0] LLR_ENTRIES = BGN_LLR_ENTRIES[3:0];
  localparam [BGN_ITER_W-1:0] ITER_MAX = BGN_ITER_MAX[BGN_ITER_W-1:0];

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_LOAD = 2'd1;
  localparam [1:0] ST_CLEAR = 2'd2;
  localparam [1:0] ST_ENTRY = 2'd3;

  // ADDRESS DECODE
  reg [CLS_W-1:0] dec_class;
  reg [BGN_CODE_IDX_W-1:0] dec_code;
  reg dec_layer;
  reg [BGN_COL_W-1:0] dec_col;
  reg [4:0] dec_stat;
  reg [BGN_DIE_W-1:0] dec_die;
  reg [3:0] dec_entry;
  wire [BGN_APB_ADDR_W-1:0] dec_code_ofs = reg_paddr - BGN_REG_CODE_BASE;
  wire [5:0] dec_stat_idx = reg_paddr[7:2];

  always @(*) begin
    dec_class = CLS_NONE;
    dec_code  = dec_code_ofs[12:10];
    dec_layer = dec_code_ofs[9];
    dec_col   = dec_code_ofs[7:2];
    dec_stat  = dec_stat_idx[4:0];
    dec_die   = reg_paddr[9:6];
    dec_entry = reg_paddr[5:2];
    if (reg_paddr[1:0] == 2'b00) begin
      case (reg_paddr)
        BGN_REG_ID:          dec_class = CLS_ID;
        BGN_REG_CTRL:        dec_class = CLS_CTRL;
        BGN_REG_HDD_ITER:    dec_class = CLS_HDD_ITER;
        BGN_REG_EMS_ITER:    dec_class = CLS_EMS_ITER;
        BGN_REG_CYCLE_LIMIT: dec_class = CLS_CYCLE_LIMIT;
        BGN_REG_ERASED_THR:  dec_class = CLS_ERASED_THR;
        BGN_REG_ABORT:       dec_class = CLS_ABORT;
        BGN_REG_STATUS:      dec_class = CLS_STATUS;
        BGN_REG_IRQ_STATUS:  dec_class = CLS_IRQ_STATUS;
        BGN_REG_IRQ_ENABLE:  dec_class = CLS_IRQ_ENABLE;
        BGN_REG_VERSION:     dec_class = CLS_VERSION;
        default: begin
          if (reg_paddr[15:8] == BGN_REG_STAT_BASE[15:8]) begin
            if ((dec_stat_idx < STATUSES) ||
                ((dec_stat_idx >= STAT_FAST_ITER) && (dec_stat_idx < STATS))) begin
              dec_class = CLS_STAT;
            end
          end else if ((reg_paddr >= BGN_REG_CODE_BASE) && (reg_paddr < CODE_END)) begin
            if (dec_code_ofs[9:0] == CODE_CTRL_OFS) begin
              dec_class = CLS_CODE_CTRL;
            end else if (dec_code_ofs[9:0] == CODE_GEOM_OFS) begin
              dec_class = CLS_CODE_GEOM;
            end else if ((dec_code_ofs[9:8] != 2'b00) && (dec_code_ofs[9:8] != 2'b11) &&
                         (dec_col < NB_MAX)) begin
              dec_class = CLS_CODE_ENTRY;
              dec_layer = dec_code_ofs[9];
            end
          end else if ((reg_paddr >= BGN_REG_LLR_BASE) && (reg_paddr < LLR_END)) begin
            if (dec_entry < LLR_ENTRIES) begin
              dec_class = CLS_LLR;
            end
          end
        end
      endcase
    end
  end

  // REGISTERS
  reg ctrl_esd_q;
  reg ctrl_fallback_q;
  reg [BGN_ITER_W-1:0] ctrl_hdd_iter_q;
  reg [BGN_ITER_W-1:0] ctrl_ems_iter_q;
  reg [DATA_W-1:0] ctrl_cycle_limit_q;
  reg [BGN_ZCOUNT_W-1:0] ctrl_erased_thr_q;
  reg [IRQ_BITS-1:1] irq_sticky_q;
  reg [IRQ_BITS-1:0] irq_enable_q;
  reg irq_q;
  reg abort_valid_q;
  reg [BGN_TAG_W-1:0] abort_tag_q;

  // Code table, LLR tables and statistics
  wire [BGN_COLDESC_W-1:0] tbl_rd_desc;
  wire tbl_load_busy;
  wire tbl_load_done;
  wire tbl_load_fail;
  wire [BGN_CODES-1:0] tbl_valid;
  wire [BGN_CODES-1:0] tbl_load_error;
  wire [BGN_REASON_TABLE_W-1:0] tbl_reason;
  wire [BGN_LLR_W-1:0] llr_rd_value;
  wire [DATA_W-1:0] stat_rd_value;

  // APB ACCESS STATE
  reg [1:0] apb_state_q;
  reg rsp_ready_q;
  reg rsp_error_q;
  reg [DATA_W-1:0] rsp_rdata_q;
  reg [CLS_W-1:0] acc_class_q;
  reg [BGN_CODE_IDX_W-1:0] acc_code_q;
  reg acc_layer_q;
  reg [BGN_COL_W-1:0] acc_col_q;
  reg [4:0] acc_stat_q;
  reg [BGN_DIE_W-1:0] acc_die_q;
  reg [3:0] acc_entry_q;
  reg acc_write_q;
  reg [DATA_W-1:0] acc_wdata_q;

  // An access is decided in its setup phase, or in its first access cycle when its setup
  // phase met the last edge of reset. PREADY, PSLVERR and PRDATA then come from the
  // response registers alone, so no input port reaches them in the same cycle.
  wire apb_access = reg_psel && reg_penable;
  wire apb_decide = reg_psel && (apb_state_q == ST_IDLE) && !rsp_ready_q;

  // The response is raised only in the access phase of an APB4 master, which lasts until
  // PREADY, so the access completes without PSEL and PENABLE. This keeps the bus inputs off
  // the table writes and the macro read enables behind them.
  wire apb_done = rsp_ready_q;

  // WRITE CHECKS
  wire dec_full_strobe = (reg_pstrb == 4'b1111);
  wire dec_code_valid = tbl_valid[dec_code];
  wire [BGN_ITER_W-1:0] dec_iter_value = reg_pwdata[BGN_ITER_W-1:0];
  wire dec_iter_bad = (dec_iter_value == {BGN_ITER_W{1'b0}}) || (dec_iter_value > ITER_MAX);

  reg dec_write_bad;
  always @(*) begin
    case (dec_class)
      CLS_NONE, CLS_ID, CLS_VERSION, CLS_STATUS: dec_write_bad = 1'b1;
      CLS_HDD_ITER, CLS_EMS_ITER: dec_write_bad = dec_iter_bad;
      CLS_CODE_GEOM, CLS_CODE_ENTRY: dec_write_bad = dec_code_valid;
      default: dec_write_bad = 1'b0;
    endcase
    if (!dec_full_strobe) begin
      dec_write_bad = 1'b1;
    end
  end

  wire dec_read_bad = (dec_class == CLS_NONE);
  wire dec_error = reg_pwrite ? dec_write_bad : dec_read_bad;
  wire dec_is_ctrl = (dec_class == CLS_CODE_CTRL) && reg_pwrite && dec_full_strobe;
  wire dec_start_load = dec_is_ctrl && reg_pwdata[0] && !dec_code_valid;
  wire dec_start_clear = dec_is_ctrl && !reg_pwdata[0] && dec_code_valid;
  wire dec_entry_read = !reg_pwrite && (dec_class == CLS_CODE_ENTRY);

  // The busy summary from the command unit is a deep reduction over the tag state, so it
  // is tested only in the clear's wait state, where it drives just the response register
  // and the clear. A header taken at the edge before is an active tag by then.
  wire clear_refused = cmd_code_busy[acc_code_q];

  wire wr_commit = apb_done && acc_write_q && !rsp_error_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_state_q <= ST_IDLE;
    end else begin
      case (apb_state_q)
        ST_IDLE: begin
          if (apb_decide && dec_start_load) begin
            apb_state_q <= ST_LOAD;
          end else if (apb_decide && dec_start_clear) begin
            apb_state_q <= ST_CLEAR;
          end else if (apb_decide && dec_entry_read) begin
            apb_state_q <= ST_ENTRY;
          end
        end
        ST_LOAD: begin
          if (tbl_load_done) begin
            apb_state_q <= ST_IDLE;
          end
        end
        default: begin
          apb_state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // READ DATA
  reg [DATA_W-1:0] rd_value;
  always @(*) begin
    rd_value = {DATA_W{1'b0}};
    case (dec_class)
      CLS_ID:          rd_value = BGN_ID_VALUE;
      CLS_VERSION:     rd_value = BGN_VERSION_VALUE;
      CLS_CTRL:        rd_value[BGN_CTRL_FALLBACK_BIT:0] = {ctrl_fallback_q, ctrl_esd_q};
      CLS_HDD_ITER:    rd_value[BGN_ITER_W-1:0] = ctrl_hdd_iter_q;
      CLS_EMS_ITER:    rd_value[BGN_ITER_W-1:0] = ctrl_ems_iter_q;
      CLS_CYCLE_LIMIT: rd_value = ctrl_cycle_limit_q;
      CLS_ERASED_THR:  rd_value[BGN_ZCOUNT_W-1:0] = ctrl_erased_thr_q;
      CLS_STATUS: begin
        rd_value[5:0]  = cmd_active_tags;
        rd_value[11:8] = cmd_free_pages;
        rd_value[16]   = pwr_stopped;
      end
      CLS_IRQ_STATUS:  rd_value[IRQ_BITS-1:0] = {irq_sticky_q, cmd_cpl_pending};
      CLS_IRQ_ENABLE:  rd_value[IRQ_BITS-1:0] = irq_enable_q;
      CLS_STAT:        rd_value = stat_rd_value;
      CLS_CODE_CTRL: begin
        rd_value[0]     = tbl_valid[dec_code];
        rd_value[1]     = tbl_load_error[dec_code];
        rd_value[23:16] = tbl_reason[dec_code*8+:8];
      end
      CLS_CODE_GEOM: begin
        rd_value[BGN_GEOM_Z_LSB+:BGN_Z_W] = reg_code_z[dec_code*BGN_Z_W+:BGN_Z_W];
        rd_value[BGN_GEOM_NB_LSB+:BGN_NB_W] = reg_code_nb[dec_code*BGN_NB_W+:BGN_NB_W];
        rd_value[BGN_GEOM_START_LSB+:2*BGN_GROUP_W] =
            reg_code_start[dec_code*2*BGN_GROUP_W+:2*BGN_GROUP_W];
      end
      CLS_LLR:         rd_value[BGN_LLR_W-1:0] = llr_rd_value;
      default:         rd_value = {DATA_W{1'b0}};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_class_q <= CLS_NONE;
      acc_code_q  <= 3'd0;
      acc_layer_q <= 1'b0;
      acc_col_q   <= 6'd0;
      acc_stat_q  <= 5'd0;
      acc_die_q   <= 4'd0;
      acc_entry_q <= 4'd0;
      acc_write_q <= 1'b0;
      acc_wdata_q <= {DATA_W{1'b0}};
    end else if (apb_decide) begin
      acc_class_q <= dec_class;
      acc_code_q  <= dec_code;
      acc_layer_q <= dec_layer;
      acc_col_q   <= dec_col;
      acc_stat_q  <= dec_stat;
      acc_die_q   <= dec_die;
      acc_entry_q <= dec_entry;
      acc_write_q <= reg_pwrite;
      acc_wdata_q <= reg_pwdata;
    end
  end

  wire [BGN_ENTRY_W-1:0] acc_entry = acc_layer_q ? tbl_rd_desc[2*BGN_ENTRY_W-1:BGN_ENTRY_W] :
      tbl_rd_desc[BGN_ENTRY_W-1:0];
  wire [DATA_W-1:0] acc_entry_value = {{(DATA_W - BGN_ENTRY_W) {1'b0}}, acc_entry};

  // RESPONSE
  // A clear answers in the cycle after its busy test, a load in the cycle after the loader
  // ends, and a code entry read in the cycle after the host copy returns the row. The
  // registers fall back to zero at the edge that completes the access.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_ready_q <= 1'b0;
      rsp_error_q <= 1'b0;
      rsp_rdata_q <= {DATA_W{1'b0}};
    end else if (apb_done) begin
      rsp_ready_q <= 1'b0;
      rsp_error_q <= 1'b0;
      rsp_rdata_q <= {DATA_W{1'b0}};
    end else begin
      case (apb_state_q)
        ST_IDLE: begin
          if (apb_decide && !dec_start_load && !dec_start_clear && !dec_entry_read) begin
            rsp_ready_q <= 1'b1;
            rsp_error_q <= dec_error;
            rsp_rdata_q <= reg_pwrite ? {DATA_W{1'b0}} : rd_value;
          end
        end
        ST_LOAD: begin
          rsp_ready_q <= tbl_load_done;
        end
        ST_CLEAR: begin
          rsp_ready_q <= apb_access;
          rsp_error_q <= apb_access && clear_refused;
        end
        default: begin
          rsp_ready_q <= 1'b1;
          rsp_rdata_q <= acc_entry_value;
        end
      endcase
    end
  end

  assign reg_prdata  = rsp_rdata_q;
  assign reg_pready  = rsp_ready_q;
  assign reg_pslverr = rsp_error_q;

  // CONTROL REGISTERS
  wire irq_clear_write = wr_commit && (acc_class_q == CLS_IRQ_STATUS);
  wire [IRQ_BITS-1:1] irq_set = {tbl_load_fail, |cmd_ignored_aborts, cmd_dup_tag};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_esd_q         <= 1'b0;
      ctrl_fallback_q    <= 1'b1;
      ctrl_hdd_iter_q    <= BGN_HDD_ITER_RST[BGN_ITER_W-1:0];
      ctrl_ems_iter_q    <= BGN_EMS_ITER_RST[BGN_ITER_W-1:0];
      ctrl_cycle_limit_q <= {DATA_W{1'b0}};
      ctrl_erased_thr_q  <= BGN_ERASED_THR_RST[BGN_ZCOUNT_W-1:0];
      irq_sticky_q       <= {(IRQ_BITS - 1) {1'b0}};
      irq_enable_q       <= {{(IRQ_BITS - 1) {1'b0}}, 1'b1};
      irq_q              <= 1'b0;
      abort_valid_q      <= 1'b0;
      abort_tag_q        <= {BGN_TAG_W{1'b0}};
    end else begin
      abort_valid_q <= 1'b0;
      if (wr_commit) begin
        case (acc_class_q)
          CLS_CTRL: begin
            ctrl_esd_q      <= acc_wdata_q[BGN_CTRL_ESD_BIT];
            ctrl_fallback_q <= acc_wdata_q[BGN_CTRL_FALLBACK_BIT];
          end
          CLS_HDD_ITER:    ctrl_hdd_iter_q <= acc_wdata_q[BGN_ITER_W-1:0];
          CLS_EMS_ITER:    ctrl_ems_iter_q <= acc_wdata_q[BGN_ITER_W-1:0];
          CLS_CYCLE_LIMIT: ctrl_cycle_limit_q <= acc_wdata_q;
          CLS_ERASED_THR:  ctrl_erased_thr_q <= acc_wdata_q[BGN_ZCOUNT_W-1:0];
          CLS_IRQ_ENABLE:  irq_enable_q <= acc_wdata_q[IRQ_BITS-1:0];
          CLS_ABORT: begin
            abort_valid_q <= 1'b1;
            abort_tag_q   <= acc_wdata_q[BGN_TAG_W-1:0];
          end
          default: begin
          end
        endcase
      end

      // A new event wins over a clear in the same cycle
      irq_sticky_q <= (irq_sticky_q & ~({(IRQ_BITS - 1) {irq_clear_write}} & acc_wdata_q[IRQ_BITS-1:1])) |
          irq_set;
      irq_q <= |({irq_sticky_q, cmd_cpl_pending} & irq_enable_q);
    end
  end

  assign reg_esd          = ctrl_esd_q;
  assign reg_fallback_en  = ctrl_fallback_q;
  assign reg_hdd_max_iter = ctrl_hdd_iter_q;
  assign reg_ems_max_iter = ctrl_ems_iter_q;
  assign reg_cycle_limit  = ctrl_cycle_limit_q;
  assign reg_erased_thr   = ctrl_erased_thr_q;
  assign reg_abort_valid  = abort_valid_q;
  assign reg_abort_tag    = abort_tag_q;
  assign reg_irq          = irq_q;

  // CODE TABLE
  wire [BGN_CODES-1:0] tbl_valid_hold = (apb_state_q == ST_CLEAR) ?
      ({{(BGN_CODES - 1) {1'b0}}, 1'b1} << acc_code_q) : {BGN_CODES{1'b0}};

  bgn_reg_code u_code (
      .clk             (clk),
      .rst_n           (rst_n),
      .tbl_code        (acc_code_q),
      .tbl_rd_code     (dec_code),
      .tbl_rd_en       (apb_decide && (dec_class == CLS_CODE_ENTRY)),
      .tbl_rd_col      (dec_col),
      .tbl_rd_desc     (tbl_rd_desc),
      .tbl_entry_wr    (wr_commit && (acc_class_q == CLS_CODE_ENTRY)),
      .tbl_entry_layer (acc_layer_q),
      .tbl_entry_col   (acc_col_q),
      .tbl_entry_data  (acc_wdata_q[BGN_ENTRY_W-1:0]),
      .tbl_geom_wr     (wr_commit && (acc_class_q == CLS_CODE_GEOM)),
      .tbl_geom_data   (acc_wdata_q[BGN_GEOM_W-1:0]),
      .tbl_load_start  (apb_decide && dec_start_load),
      .tbl_load_busy   (tbl_load_busy),
      .tbl_load_done   (tbl_load_done),
      .tbl_load_fail   (tbl_load_fail),
      .tbl_valid_clear (apb_access && (apb_state_q == ST_CLEAR) && !clear_refused),
      .tbl_valid_hold  (tbl_valid_hold),
      .tbl_valid       (tbl_valid),
      .tbl_load_error  (tbl_load_error),
      .tbl_reason      (tbl_reason),
      .reg_code_valid  (reg_code_valid),
      .reg_code_z      (reg_code_z),
      .reg_code_nb     (reg_code_nb),
      .reg_code_start  (reg_code_start),
      .syn_col_code    (syn_col_code),
      .syn_col_idx     (syn_col_idx),
      .reg_syn_col_desc(reg_syn_col_desc),
      .hdd_col_code    (hdd_col_code),
      .hdd_col_idx     (hdd_col_idx),
      .reg_hdd_col_desc(reg_hdd_col_desc),
      .enc_col_code    (enc_col_code),
      .enc_col_idx     (enc_col_idx),
      .reg_enc_col_desc(reg_enc_col_desc),
      .sch_col_code    (sch_col_code),
      .sch_col_idx     (sch_col_idx),
      .reg_sch_col_desc(reg_sch_col_desc)
  );

  // LLR TABLES
  bgn_reg_llr u_llr (
      .clk          (clk),
      .rst_n        (rst_n),
      .llr_wr_en    (wr_commit && (acc_class_q == CLS_LLR)),
      .llr_wr_die   (acc_die_q),
      .llr_wr_entry (acc_entry_q),
      .llr_wr_value (acc_wdata_q[BGN_LLR_W-1:0]),
      .llr_rd_die   (dec_die),
      .llr_rd_entry (dec_entry),
      .llr_rd_value (llr_rd_value),
      .llr_die      (llr_die),
      .reg_llr_table(reg_llr_table)
  );

  // STATISTICS
  bgn_reg_stats u_stats (
      .clk               (clk),
      .rst_n             (rst_n),
      .cmd_cpl_fire      (cmd_cpl_fire),
      .cmd_cpl_data      (cmd_cpl_data),
      .cmd_dup_tag       (cmd_dup_tag),
      .cmd_ignored_aborts(cmd_ignored_aborts),
      .pwr_soft_en_s1    (pwr_soft_en_s1),
      .stat_clear        (wr_commit && (acc_class_q == CLS_STAT)),
      .stat_clear_idx    (acc_stat_q),
      .stat_rd_idx       (dec_stat),
      .stat_rd_value     (stat_rd_value)
  );

  wire reg_unused = ^{reg_pprot, tbl_load_busy, dec_code_ofs[15:13]};

endmodule
