// Sizes that set port widths, read ahead of the module header.
// Port lists come before the body that includes bgn_defs.vh, so the sizes that a port width
// depends on are macros here, and bgn_defs.vh takes its localparams from them. BGN_REDUCED
// selects the largest circulant of the reduced configuration, and BGN_REDUCED_NM the message
// length of the reduced check-node lane. Both serve layouts of units that do not fit at full size.
`ifndef BGN_SIZE_VH
`define BGN_SIZE_VH

// LARGEST CIRCULANT
`ifdef BGN_REDUCED
`define BGN_SIZE_Z_MAX 32
`else
`define BGN_SIZE_Z_MAX 192
`endif

// MESSAGE ENTRIES
`ifdef BGN_REDUCED_NM
`define BGN_SIZE_NM 4
`define BGN_SIZE_NM_W 2
`else
`define BGN_SIZE_NM 16
`define BGN_SIZE_NM_W 4
`endif

// SOFT ENGINE
`define BGN_SIZE_LANES 16
`define BGN_SIZE_BANK_ADDR_W 9  // 432 rows, kept in the reduced build

// DERIVED WIDTHS
`define BGN_SIZE_GF_BITS 6
`define BGN_SIZE_COL_BITS (`BGN_SIZE_Z_MAX * `BGN_SIZE_GF_BITS)
`define BGN_SIZE_COST_W 7
`define BGN_SIZE_ENTRY_MSG_W (`BGN_SIZE_GF_BITS + `BGN_SIZE_COST_W)
`define BGN_SIZE_MSG_W (`BGN_SIZE_NM * `BGN_SIZE_ENTRY_MSG_W)
`define BGN_SIZE_ROW_BITS (`BGN_SIZE_LANES * `BGN_SIZE_GF_BITS)  // one symbol per bank
`define BGN_SIZE_ROW_ADDR (`BGN_SIZE_LANES * `BGN_SIZE_BANK_ADDR_W)  // one address per bank

// CODE FIELDS AND TABLES
`define BGN_SIZE_LAYERS 2
`define BGN_SIZE_NB_MAX 36
`define BGN_SIZE_NB_W 6
`define BGN_SIZE_Z_W 8
`define BGN_SIZE_SHIFT_W 8
`define BGN_SIZE_COL_W 6  // block column index
`define BGN_SIZE_CODES 8
`define BGN_SIZE_CODE_IDX_W 3
`define BGN_SIZE_GROUP_W 4
`define BGN_SIZE_REASON_W 8  // loader check that failed
`define BGN_SIZE_ENTRY_W (1 + `BGN_SIZE_SHIFT_W + `BGN_SIZE_GF_BITS)  // {nonzero, shift, coefficient}
`define BGN_SIZE_COLDESC_W (`BGN_SIZE_LAYERS * `BGN_SIZE_ENTRY_W)  // one entry per layer
`define BGN_SIZE_Z_TABLE_W (`BGN_SIZE_CODES * `BGN_SIZE_Z_W)
`define BGN_SIZE_NB_TABLE_W (`BGN_SIZE_CODES * `BGN_SIZE_NB_W)
`define BGN_SIZE_START_TABLE_W (`BGN_SIZE_CODES * `BGN_SIZE_LAYERS * `BGN_SIZE_GROUP_W)
`define BGN_SIZE_REASON_TABLE_W (`BGN_SIZE_CODES * `BGN_SIZE_REASON_W)
`define BGN_SIZE_COL_LIST_W (`BGN_SIZE_NB_MAX * `BGN_SIZE_COL_W)  // column indices of one layer
`define BGN_SIZE_DESC_TABLE_W (`BGN_SIZE_NB_MAX * `BGN_SIZE_COLDESC_W)  // descriptors of one code
`define BGN_SIZE_GEOM_START_LSB 16  // CODE_GEOM start groups, above two reserved bits
`define BGN_SIZE_GEOM_W (`BGN_SIZE_GEOM_START_LSB + `BGN_SIZE_LAYERS * `BGN_SIZE_GROUP_W)

// LLR TABLES
`define BGN_SIZE_LLR_W 6
`define BGN_SIZE_LLR_ENTRIES 10
`define BGN_SIZE_DIE_W 4
`define BGN_SIZE_LLR_TABLE_W (`BGN_SIZE_LLR_ENTRIES * `BGN_SIZE_LLR_W)  // one die

// TAGS, PAGES AND COUNTS
`define BGN_SIZE_TAGS 32
`define BGN_SIZE_TAG_W 5
`define BGN_SIZE_PAGES 8
`define BGN_SIZE_PAGE_W 3
`define BGN_SIZE_PAGE_ADDR_W 9  // page times 36 plus column
`define BGN_SIZE_FAST_SLOTS 2
`define BGN_SIZE_SOFT_SLOTS 2
`define BGN_SIZE_ITER_W 5
`define BGN_SIZE_CPL_STATUS_W 4
`define BGN_SIZE_JOB_KIND_W 2
`define BGN_SIZE_FLIP_W 16
`define BGN_SIZE_ZCOUNT_W 16
`define BGN_SIZE_ABORT_IGN_W 2
`define BGN_SIZE_CYCLE_LIMIT_W 32
`define BGN_SIZE_BEATS_W 8  // beats of one sector, frame or burst request
`define BGN_SIZE_BYTES_W 6  // bytes of one beat, 0 to 32

// STREAMS, AXI4 AND APB
`define BGN_SIZE_CMD_W 128
`define BGN_SIZE_ENC_W 256
`define BGN_SIZE_ENC_USER_W (`BGN_SIZE_TAG_W + 1)  // {bad, tag}
`define BGN_SIZE_CPL_W 64
`define BGN_SIZE_AXI_ADDR_W 40
`define BGN_SIZE_AXI_DATA_W 256
`define BGN_SIZE_AXI_STRB_W (`BGN_SIZE_AXI_DATA_W / 8)
`define BGN_SIZE_AXI_ID_W 4
`define BGN_SIZE_AXI_LEN_W 8
`define BGN_SIZE_BUF_ADDR_W (`BGN_SIZE_AXI_ADDR_W - 5)  // 32-byte beats
`define BGN_SIZE_APB_ADDR_W 16
`define BGN_SIZE_APB_DATA_W 32
`define BGN_SIZE_APB_STRB_W (`BGN_SIZE_APB_DATA_W / 8)

// RECORDS
// Each record width is the sum of its fields, so a field change moves every port that carries it.
// Elaboration stops when a record's field chain in bgn_defs.vh does not end at its width here.
`define BGN_SIZE_JOB_PAGE_LSB (`BGN_SIZE_TAG_W + `BGN_SIZE_JOB_KIND_W + `BGN_SIZE_CODE_IDX_W + \
    `BGN_SIZE_DIE_W + `BGN_SIZE_BUF_ADDR_W)
`define BGN_SIZE_JOB_W (`BGN_SIZE_JOB_PAGE_LSB + `BGN_SIZE_PAGE_W)
`define BGN_SIZE_SJOB_W (`BGN_SIZE_JOB_W + 2 * `BGN_SIZE_PAGE_W + 2)
`define BGN_SIZE_RES_W (`BGN_SIZE_TAG_W + `BGN_SIZE_CODE_IDX_W + `BGN_SIZE_BUF_ADDR_W + 2 + \
    `BGN_SIZE_CPL_STATUS_W + `BGN_SIZE_ITER_W + 2 * `BGN_SIZE_FLIP_W)
`define BGN_SIZE_SRES_W (`BGN_SIZE_TAG_W + `BGN_SIZE_CODE_IDX_W + `BGN_SIZE_BUF_ADDR_W + 2 + \
    `BGN_SIZE_JOB_KIND_W + `BGN_SIZE_CPL_STATUS_W + `BGN_SIZE_ITER_W + 3 * `BGN_SIZE_PAGE_W)
`define BGN_SIZE_ENC_INFO_W (1 + `BGN_SIZE_TAG_W + `BGN_SIZE_CPL_STATUS_W + 2 * `BGN_SIZE_BEATS_W)

`endif
