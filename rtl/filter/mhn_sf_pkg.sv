package mhn_sf_pkg;

  import mhn_pkg::*;

  localparam int unsigned SF_CODE_W = SF_ECC_W + SF_ENTRY_W;
  localparam int unsigned SF_ROW_ADDR_W = SF_SET_W - SF_BANK_W;
  localparam int unsigned SF_WQ_DEPTH = 4;
  localparam int unsigned SF_WQ_COUNT_W = $clog2(SF_WQ_DEPTH + 1);
  localparam int unsigned SF_RAS_DEPTH = 4;
  localparam int unsigned SF_RAS_COUNT_W = $clog2(SF_RAS_DEPTH + 1);

  // row with the check bits stripped
  typedef struct packed {
    logic [SF_PLRU_W-1:0]    plru;
    sf_entry_t [SF_WAYS-1:0] entries;
  } sf_plain_row_t;

  typedef struct packed {
    logic [SF_WAYS-1:0]               corrected;
    logic [SF_WAYS-1:0]               uncorrected;
    logic [SF_WAYS-1:0][SF_ECC_W-1:0] syndrome;
  } sf_row_errors_t;

  // one pipeline slot, a tracker lookup or a debug read
  typedef struct packed {
    logic        valid;
    logic        debug;
    lookup_req_t req;
  } sf_op_t;

  typedef struct packed {
    logic                   valid;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [BI_SLOT_W-1:0]   slot;
  } sf_evict_mark_t;

  typedef struct packed {
    logic [SF_SET_W-1:0] set;
    sf_row_errors_t      errors;
  } sf_ras_record_t;

  // field helpers take the whole word and use one field of it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SF_SET_W-1:0] line_set(input logic [LINE_ADDR_W-1:0] line_addr);
    return line_addr[SF_SET_W-1:0];
  endfunction

  function automatic logic [SF_TAG_W-1:0] line_tag(input logic [LINE_ADDR_W-1:0] line_addr);
    return line_addr[LINE_ADDR_W-1:SF_SET_W];
  endfunction

  function automatic logic [SF_BANK_W-1:0] set_bank(input logic [SF_SET_W-1:0] set);
    return set[SF_BANK_W-1:0];
  endfunction

  function automatic logic [SF_ROW_ADDR_W-1:0] set_row(input logic [SF_SET_W-1:0] set);
    return set[SF_SET_W-1:SF_BANK_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
