// Shared widths, fields, opcodes and status codes of the instance.
// Included inside every module body, so it carries no include guard.
// Every unit includes the whole file, so most of these are unused in any one module
// verilator lint_off UNUSEDPARAM
`include "bgn_size.vh"

// FIELD AND CODE LIMITS
localparam integer BGN_GF_BITS      = `BGN_SIZE_GF_BITS;  // GF(64) symbol
localparam integer BGN_GF_POLY      = 'h43;            // x^6 + x + 1
localparam integer BGN_LAYERS       = `BGN_SIZE_LAYERS;
localparam integer BGN_NB_MIN       = 3;
localparam integer BGN_NB_MAX       = `BGN_SIZE_NB_MAX;
localparam integer BGN_NB_W         = `BGN_SIZE_NB_W;
localparam integer BGN_Z_MIN        = 32;
localparam integer BGN_Z_MAX        = `BGN_SIZE_Z_MAX;
localparam integer BGN_Z_W          = `BGN_SIZE_Z_W;
localparam integer BGN_SHIFT_W      = `BGN_SIZE_SHIFT_W;
localparam integer BGN_COL_W        = `BGN_SIZE_COL_W;  // block column index
localparam integer BGN_COL_BITS     = `BGN_SIZE_COL_BITS;  // 1152, one column word
localparam integer BGN_CODES        = `BGN_SIZE_CODES;
localparam integer BGN_CODE_IDX_W   = `BGN_SIZE_CODE_IDX_W;
localparam integer BGN_GROUP_W      = `BGN_SIZE_GROUP_W;  // starting group, ceil(Z/16) - 1 at most 11
localparam integer BGN_REASON_W     = `BGN_SIZE_REASON_W;  // loader check that failed
localparam integer BGN_N_MAX        = BGN_NB_MAX * BGN_Z_MAX;   // 6912 symbols
localparam integer BGN_PLANE_BITS_MAX = BGN_N_MAX * BGN_GF_BITS; // 41472 bits

// Code table entry: {nonzero, shift, coefficient}
localparam integer BGN_ENTRY_W      = `BGN_SIZE_ENTRY_W;  // 15
localparam integer BGN_ENTRY_COEF_LSB  = 0;
localparam integer BGN_ENTRY_SHIFT_LSB = BGN_GF_BITS;
localparam integer BGN_ENTRY_NZ_BIT    = BGN_GF_BITS + BGN_SHIFT_W;
localparam integer BGN_ENTRY_VALUE_W   = BGN_SHIFT_W + BGN_GF_BITS;  // 14, {shift, coefficient}
// Column descriptor: layer 1 entry above layer 0 entry
localparam integer BGN_COLDESC_W    = `BGN_SIZE_COLDESC_W;  // 30
// Packed tables, one field per code or per column
localparam integer BGN_Z_TABLE_W      = `BGN_SIZE_Z_TABLE_W;      // 64
localparam integer BGN_NB_TABLE_W     = `BGN_SIZE_NB_TABLE_W;     // 48
localparam integer BGN_START_TABLE_W  = `BGN_SIZE_START_TABLE_W;  // 64
localparam integer BGN_REASON_TABLE_W = `BGN_SIZE_REASON_TABLE_W; // 64
localparam integer BGN_COL_LIST_W     = `BGN_SIZE_COL_LIST_W;     // 216
localparam integer BGN_DESC_TABLE_W   = `BGN_SIZE_DESC_TABLE_W;   // 1080

// LLRS AND MESSAGES
localparam integer BGN_LLR_W        = `BGN_SIZE_LLR_W;  // signed bit LLR, -31..31
localparam integer BGN_LLR_MAX      = 31;
localparam integer BGN_DIES         = 16;
localparam integer BGN_DIE_W        = `BGN_SIZE_DIE_W;
localparam integer BGN_LEVELS       = 8;               // 3-bit read level {hard, soft A, soft B}
localparam integer BGN_LLR_ENTRIES  = `BGN_SIZE_LLR_ENTRIES;  // 8 soft levels, then hard 0, hard 1
localparam integer BGN_LLR_TABLE_W  = `BGN_SIZE_LLR_TABLE_W;  // 60, one die
localparam integer BGN_COST_W       = `BGN_SIZE_COST_W;  // unsigned saturating cost, frozen by the width study
localparam integer BGN_COST_MAX     = (1 << BGN_COST_W) - 1;
localparam integer BGN_NM           = `BGN_SIZE_NM;    // message entries
localparam integer BGN_NM_W         = `BGN_SIZE_NM_W;
localparam integer BGN_ENTRY_MSG_W  = `BGN_SIZE_ENTRY_MSG_W;  // 13, {cost, symbol}
localparam integer BGN_MSG_W        = `BGN_SIZE_MSG_W;  // 208
localparam integer BGN_INC_W        = 4;               // c2v cost increment
localparam integer BGN_INC_MAX      = (1 << BGN_INC_W) - 1;
localparam integer BGN_C2V_W        = BGN_NM * BGN_GF_BITS + (BGN_NM - 1) * BGN_INC_W;  // 156
localparam integer BGN_POST_W       = 7;               // posterior cost, at least BGN_COST_W
localparam integer BGN_POST_MAX     = (1 << BGN_POST_W) - 1;
localparam integer BGN_POST_ENTRY_W = BGN_GF_BITS + BGN_POST_W;       // 13, {cost, symbol}
localparam integer BGN_POST_MSG_W   = BGN_NM * BGN_POST_ENTRY_W;      // 208, entries without the floor
localparam integer BGN_MERGE_STEPS  = BGN_NM + BGN_NM / 4;  // 20, merge ECN steps before compaction
localparam integer BGN_LANES        = `BGN_SIZE_LANES;  // CNU lanes, symbols per soft window
localparam integer BGN_ROW_BITS     = `BGN_SIZE_ROW_BITS;  // 96, one symbol per bank

// HARD-DECISION DECODER
localparam integer BGN_HDD_REL_W    = 2;               // reliability counter
localparam integer BGN_HDD_REL_MAX  = 3;
localparam integer BGN_HDD_REL_INIT = 1;
localparam integer BGN_HDD_CNT_W    = 2;               // per-check count of doubly outvoted symbols
localparam integer BGN_HDD_CNT_MANY = 2;               // two or more
localparam integer BGN_ITER_W       = `BGN_SIZE_ITER_W;  // 0..16
localparam integer BGN_ITER_MAX     = 16;
localparam integer BGN_HDD_ITER_RST = 16;
localparam integer BGN_EMS_ITER_RST = 8;

// TAGS, PAGES AND QUEUES
localparam integer BGN_TAGS         = `BGN_SIZE_TAGS;
localparam integer BGN_TAG_W        = `BGN_SIZE_TAG_W;
localparam integer BGN_PAGES        = `BGN_SIZE_PAGES;
localparam integer BGN_PAGE_W       = `BGN_SIZE_PAGE_W;
localparam integer BGN_PAGE_ROWS    = BGN_PAGES * BGN_NB_MAX;         // 288 column words
localparam integer BGN_PAGE_ADDR_W  = `BGN_SIZE_PAGE_ADDR_W;
localparam integer BGN_FAST_SLOTS   = `BGN_SIZE_FAST_SLOTS;
localparam integer BGN_FLIP_W       = `BGN_SIZE_FLIP_W;  // N * 6 <= 41472
localparam integer BGN_ZCOUNT_W     = `BGN_SIZE_ZCOUNT_W;  // zero bits in a plane
localparam integer BGN_CYCLE_LIMIT_W = `BGN_SIZE_CYCLE_LIMIT_W;
localparam integer BGN_BEATS_W      = `BGN_SIZE_BEATS_W;   // beats of one sector, frame or burst request
localparam integer BGN_BYTES_W      = `BGN_SIZE_BYTES_W;   // bytes of one beat, 0 to 32

// STREAM PORTS
localparam integer BGN_CMD_W        = `BGN_SIZE_CMD_W;
localparam integer BGN_ENC_W        = `BGN_SIZE_ENC_W;
localparam integer BGN_ENC_USER_W   = `BGN_SIZE_ENC_USER_W;  // {bad, tag}
localparam integer BGN_CPL_W        = `BGN_SIZE_CPL_W;

// AXI4 MASTER
localparam integer BGN_AXI_ADDR_W   = `BGN_SIZE_AXI_ADDR_W;
localparam integer BGN_AXI_DATA_W   = `BGN_SIZE_AXI_DATA_W;
localparam integer BGN_AXI_STRB_W   = `BGN_SIZE_AXI_STRB_W;
localparam integer BGN_AXI_ID_W     = `BGN_SIZE_AXI_ID_W;
localparam integer BGN_AXI_LEN_W    = `BGN_SIZE_AXI_LEN_W;
localparam integer BGN_AXI_RD_ID    = 0;
localparam integer BGN_AXI_WR_ID    = 1;
localparam integer BGN_AXI_MAX_BEATS = 16;
localparam integer BGN_AXI_OUTSTANDING = 16;
localparam integer BGN_AXI_BOUNDARY = 512;             // bursts never cross
localparam integer BGN_BEAT_BYTES   = BGN_AXI_DATA_W / 8;             // 32
localparam integer BGN_BUF_ADDR_W   = `BGN_SIZE_BUF_ADDR_W;  // 32-byte aligned

// APB
localparam integer BGN_APB_ADDR_W   = `BGN_SIZE_APB_ADDR_W;
localparam integer BGN_APB_DATA_W   = `BGN_SIZE_APB_DATA_W;
localparam integer BGN_APB_STRB_W   = `BGN_SIZE_APB_STRB_W;

// COMMAND HEADER FIELDS (bit positions in the 128-bit header beat)
localparam integer BGN_HDR_OP_LSB   = 0;
localparam integer BGN_HDR_OP_W     = 4;
localparam integer BGN_HDR_TAG_LSB  = 8;
localparam integer BGN_HDR_CODE_LSB = 16;
localparam integer BGN_HDR_DIE_LSB  = 24;
localparam integer BGN_HDR_ADDR_LSB = 32;              // byte address, bits [36:32] ignored

// OPCODES
localparam [3:0] BGN_OP_DECODE_HARD = 4'd1;
localparam [3:0] BGN_OP_DECODE_SOFT = 4'd2;
localparam [3:0] BGN_OP_ENCODE      = 4'd3;
localparam [3:0] BGN_OP_ABORT       = 4'd4;

// COMPLETION FIELDS (bit positions in the 64-bit completion)
localparam integer BGN_CPL_TAG_LSB    = 0;
localparam integer BGN_CPL_STATUS_LSB = 8;
localparam integer BGN_CPL_STATUS_W   = `BGN_SIZE_CPL_STATUS_W;
localparam integer BGN_CPL_PATH_LSB   = 12;
localparam integer BGN_CPL_PATH_W     = 2;
localparam integer BGN_CPL_CRC_BIT    = 14;
localparam integer BGN_CPL_ITER_LSB   = 16;
localparam integer BGN_CPL_F01_LSB    = 24;
localparam integer BGN_CPL_F10_LSB    = 40;

// STATUS CODES
localparam [3:0] BGN_ST_OK_FAST       = 4'd0;
localparam [3:0] BGN_ST_OK_SOFT       = 4'd1;
localparam [3:0] BGN_ST_OK_ENCODE     = 4'd2;
localparam [3:0] BGN_ST_ERASED        = 4'd3;
localparam [3:0] BGN_ST_REREAD        = 4'd4;
localparam [3:0] BGN_ST_UNCORRECTABLE = 4'd5;
localparam [3:0] BGN_ST_ABORTED       = 4'd6;
localparam [3:0] BGN_ST_TIMEOUT       = 4'd7;
localparam [3:0] BGN_ST_DMA_ERROR     = 4'd8;
localparam [3:0] BGN_ST_CODE_ERROR    = 4'd9;
localparam [3:0] BGN_ST_LENGTH_ERROR  = 4'd10;
localparam [3:0] BGN_ST_OPCODE_ERROR  = 4'd11;
localparam integer BGN_STATUSES       = 12;

// COMPLETION PATHS
localparam [1:0] BGN_PATH_PARSER  = 2'd0;
localparam [1:0] BGN_PATH_FAST    = 2'd1;
localparam [1:0] BGN_PATH_SOFT    = 2'd2;
localparam [1:0] BGN_PATH_ENCODE  = 2'd3;

// INTERNAL JOB DESCRIPTOR {page, addr, die, code, kind, tag}
localparam integer BGN_JOB_TAG_LSB  = 0;
localparam integer BGN_JOB_KIND_LSB = BGN_JOB_TAG_LSB + BGN_TAG_W;        // 5
localparam integer BGN_JOB_KIND_W   = `BGN_SIZE_JOB_KIND_W;
localparam integer BGN_JOB_CODE_LSB = BGN_JOB_KIND_LSB + BGN_JOB_KIND_W;  // 7
localparam integer BGN_JOB_DIE_LSB  = BGN_JOB_CODE_LSB + BGN_CODE_IDX_W;  // 10
localparam integer BGN_JOB_ADDR_LSB = BGN_JOB_DIE_LSB + BGN_DIE_W;        // 14
localparam integer BGN_JOB_PAGE_LSB = `BGN_SIZE_JOB_PAGE_LSB;                // 49
localparam integer BGN_JOB_W        = `BGN_SIZE_JOB_W;                      // 52
localparam [1:0] BGN_KIND_HARD      = 2'd0;            // hard read, fast path first
localparam [1:0] BGN_KIND_SOFT      = 2'd1;            // three planes, soft engine
localparam [1:0] BGN_KIND_FALLBACK  = 2'd2;            // hard-input EMS after a fast-path failure
localparam [1:0] BGN_KIND_ENCODE    = 2'd3;

// REGISTER MAP (byte offsets)
localparam [15:0] BGN_REG_ID          = 16'h0000;
localparam [15:0] BGN_REG_CTRL        = 16'h0004;
localparam [15:0] BGN_REG_HDD_ITER    = 16'h0008;
localparam [15:0] BGN_REG_EMS_ITER    = 16'h000C;
localparam [15:0] BGN_REG_CYCLE_LIMIT = 16'h0010;
localparam [15:0] BGN_REG_ERASED_THR  = 16'h0014;
localparam [15:0] BGN_REG_ABORT       = 16'h0018;
localparam [15:0] BGN_REG_STATUS      = 16'h001C;
localparam [15:0] BGN_REG_IRQ_STATUS  = 16'h0020;
localparam [15:0] BGN_REG_IRQ_ENABLE  = 16'h0024;
localparam [15:0] BGN_REG_VERSION     = 16'h0028;
localparam [15:0] BGN_REG_STAT_BASE   = 16'h0100;  // statistics counters, 4 bytes each
localparam [15:0] BGN_REG_CODE_BASE   = 16'h1000;  // code c at BASE + c * 0x400
localparam [15:0] BGN_REG_LLR_BASE    = 16'h4000;  // die d entry k at BASE + d * 0x40 + k * 4
localparam [31:0] BGN_ID_VALUE        = 32'h42474E31;  // "BGN1"
localparam [31:0] BGN_VERSION_VALUE   = 32'h00010000;  // release 1.0: {major 16 bits, minor 16 bits}

// CODE_GEOM FIELDS {layer 1 start, layer 0 start, reserved, Nb, Z}
localparam integer BGN_GEOM_Z_LSB        = 0;
localparam integer BGN_GEOM_NB_LSB       = BGN_GEOM_Z_LSB + BGN_Z_W;   // 8
localparam integer BGN_GEOM_START_LSB    = `BGN_SIZE_GEOM_START_LSB;   // 16
localparam integer BGN_GEOM_W            = `BGN_SIZE_GEOM_W;           // 24

localparam integer BGN_CTRL_ESD_BIT      = 0;      // early-stop disable
localparam integer BGN_CTRL_FALLBACK_BIT = 1;      // fast-path failure falls back to soft
localparam integer BGN_ERASED_THR_RST    = 64;

localparam integer BGN_IRQ_CPL_BIT       = 0;      // completion queue not empty (level)
localparam integer BGN_IRQ_DUP_BIT       = 1;      // duplicate tag dropped
localparam integer BGN_IRQ_ABORT_BIT     = 2;      // abort or timeout of an idle tag ignored
localparam integer BGN_IRQ_LOAD_BIT      = 3;      // code load check failed

// Statistics counters, index i at BGN_REG_STAT_BASE + 4 * i
localparam integer BGN_STAT_CPL_BASE     = 0;      // 0..11 completions per status
localparam integer BGN_STAT_FAST_ITER    = 16;
localparam integer BGN_STAT_SOFT_ITER    = 17;
localparam integer BGN_STAT_SOFT_CYCLES  = 18;
localparam integer BGN_STAT_FLIP01       = 19;
localparam integer BGN_STAT_FLIP10       = 20;
localparam integer BGN_STAT_DUP_TAG      = 21;
localparam integer BGN_STAT_ABORT_IGN    = 22;
localparam integer BGN_STATS             = 23;
localparam integer BGN_ABORT_IGN_W       = `BGN_SIZE_ABORT_IGN_W;  // aborts ignored in one cycle, 0 to 3

// FAST-PATH RESULT {flips10, flips01, iterations, status, has_data, slot, addr, code, tag}
localparam integer BGN_RES_TAG_LSB   = 0;
localparam integer BGN_RES_CODE_LSB  = BGN_RES_TAG_LSB + BGN_TAG_W;           // 5
localparam integer BGN_RES_ADDR_LSB  = BGN_RES_CODE_LSB + BGN_CODE_IDX_W;     // 8
localparam integer BGN_RES_SLOT_BIT  = BGN_RES_ADDR_LSB + BGN_BUF_ADDR_W;     // 43
localparam integer BGN_RES_DATA_BIT  = BGN_RES_SLOT_BIT + 1;                  // 44
localparam integer BGN_RES_STAT_LSB  = BGN_RES_DATA_BIT + 1;                  // 45
localparam integer BGN_RES_ITER_LSB  = BGN_RES_STAT_LSB + BGN_CPL_STATUS_W;   // 49
localparam integer BGN_RES_F01_LSB   = BGN_RES_ITER_LSB + BGN_ITER_W;         // 54
localparam integer BGN_RES_F10_LSB   = BGN_RES_F01_LSB + BGN_FLIP_W;          // 70
localparam integer BGN_RES_W         = `BGN_SIZE_RES_W;                       // 86

// SOFT JOB DESCRIPTOR {erased, zero, page B, page A, job}
// The job's page field holds the hard plane. Fallback jobs leave pages A and B unused.
localparam integer BGN_SJOB_PAGE_A_LSB = BGN_JOB_W;                            // 52
localparam integer BGN_SJOB_PAGE_B_LSB = BGN_SJOB_PAGE_A_LSB + BGN_PAGE_W;    // 55
localparam integer BGN_SJOB_ZERO_BIT   = BGN_SJOB_PAGE_B_LSB + BGN_PAGE_W;    // 58, hard plane is a codeword
localparam integer BGN_SJOB_ERASED_BIT = BGN_SJOB_ZERO_BIT + 1;               // 59
localparam integer BGN_SJOB_W          = `BGN_SIZE_SJOB_W;                    // 60

// SOFT RESULT {page B, page A, page, iterations, status, kind, from page, slot, addr, code, tag}
localparam integer BGN_SRES_TAG_LSB    = 0;
localparam integer BGN_SRES_CODE_LSB   = BGN_SRES_TAG_LSB + BGN_TAG_W;          // 5
localparam integer BGN_SRES_ADDR_LSB   = BGN_SRES_CODE_LSB + BGN_CODE_IDX_W;    // 8
localparam integer BGN_SRES_SLOT_BIT   = BGN_SRES_ADDR_LSB + BGN_BUF_ADDR_W;    // 43
localparam integer BGN_SRES_SRC_BIT    = BGN_SRES_SLOT_BIT + 1;                 // 44, data is the hard plane
localparam integer BGN_SRES_KIND_LSB   = BGN_SRES_SRC_BIT + 1;                  // 45
localparam integer BGN_SRES_STAT_LSB   = BGN_SRES_KIND_LSB + BGN_JOB_KIND_W;    // 47
localparam integer BGN_SRES_ITER_LSB   = BGN_SRES_STAT_LSB + BGN_CPL_STATUS_W;  // 51
localparam integer BGN_SRES_PAGE_LSB   = BGN_SRES_ITER_LSB + BGN_ITER_W;        // 56
localparam integer BGN_SRES_PAGE_A_LSB = BGN_SRES_PAGE_LSB + BGN_PAGE_W;        // 59
localparam integer BGN_SRES_PAGE_B_LSB = BGN_SRES_PAGE_A_LSB + BGN_PAGE_W;      // 62
localparam integer BGN_SRES_W          = `BGN_SIZE_SRES_W;                      // 65

// ENCODER FRAME RECORD {frame beats, data beats, status, tag, frame}
// A record without the frame bit carries only a completion.
localparam integer BGN_INFO_FRAME_BIT       = 0;
localparam integer BGN_INFO_TAG_LSB         = BGN_INFO_FRAME_BIT + 1;                // 1
localparam integer BGN_INFO_STAT_LSB        = BGN_INFO_TAG_LSB + BGN_TAG_W;          // 6
localparam integer BGN_INFO_DATA_BEATS_LSB  = BGN_INFO_STAT_LSB + BGN_CPL_STATUS_W;  // 10
localparam integer BGN_INFO_FRAME_BEATS_LSB = BGN_INFO_DATA_BEATS_LSB + BGN_BEATS_W; // 18
localparam integer BGN_ENC_INFO_W           = `BGN_SIZE_ENC_INFO_W;                  // 26

// SOFT ENGINE
localparam integer BGN_SOFT_SLOTS   = `BGN_SIZE_SOFT_SLOTS;
localparam integer BGN_GROUPS_MAX   = (BGN_Z_MAX + BGN_LANES - 1) / BGN_LANES;   // 12
localparam integer BGN_GROUP_ROWS   = BGN_GROUPS_MAX;                            // bank rows per column
localparam integer BGN_BANK_DEPTH   = BGN_NB_MAX * BGN_GROUP_ROWS;               // 432 symbols per bank
localparam integer BGN_BANK_ADDR_W  = `BGN_SIZE_BANK_ADDR_W;
localparam integer BGN_POST_WORD_W  = BGN_POST_MSG_W + BGN_POST_W;                // 215, entries and floor
localparam integer BGN_C2V_DEPTH    = BGN_LAYERS * BGN_GROUPS_MAX * BGN_NB_MAX;  // 864 edges per lane
localparam integer BGN_C2V_ADDR_W   = 10;

// verilator lint_on UNUSEDPARAM

// RECORD WIDTHS
// The ports take each record width from bgn_size.vh, which repeats the field lists laid out
// here. Verilog-2005 has no static assertion, so a generate branch with $fatal stops elaboration
// when a field changes in one file and not in the other.
generate
  if (BGN_JOB_ADDR_LSB + BGN_BUF_ADDR_W != BGN_JOB_PAGE_LSB
      || BGN_JOB_PAGE_LSB + BGN_PAGE_W != BGN_JOB_W) begin : g_bgn_job_width
    $fatal(1, "job descriptor fields end at bit %0d, but bgn_size.vh gives %0d bits",
           BGN_JOB_ADDR_LSB + BGN_BUF_ADDR_W + BGN_PAGE_W, BGN_JOB_W);
  end
  if (BGN_SJOB_ERASED_BIT + 1 != BGN_SJOB_W) begin : g_bgn_sjob_width
    $fatal(1, "soft job fields end at bit %0d, but bgn_size.vh gives %0d bits",
           BGN_SJOB_ERASED_BIT + 1, BGN_SJOB_W);
  end
  if (BGN_RES_F10_LSB + BGN_FLIP_W != BGN_RES_W) begin : g_bgn_res_width
    $fatal(1, "fast-path result fields end at bit %0d, but bgn_size.vh gives %0d bits",
           BGN_RES_F10_LSB + BGN_FLIP_W, BGN_RES_W);
  end
  if (BGN_SRES_PAGE_B_LSB + BGN_PAGE_W != BGN_SRES_W) begin : g_bgn_sres_width
    $fatal(1, "soft result fields end at bit %0d, but bgn_size.vh gives %0d bits",
           BGN_SRES_PAGE_B_LSB + BGN_PAGE_W, BGN_SRES_W);
  end
  if (BGN_INFO_FRAME_BEATS_LSB + BGN_BEATS_W != BGN_ENC_INFO_W) begin : g_bgn_info_width
    $fatal(1, "encoder frame record fields end at bit %0d, but bgn_size.vh gives %0d bits",
           BGN_INFO_FRAME_BEATS_LSB + BGN_BEATS_W, BGN_ENC_INFO_W);
  end
endgenerate
