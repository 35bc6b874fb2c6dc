// Types shared inside the snoop-filter pipeline
package sph_sf_pkg;

  import sph_cfg_pkg::*;
  import sph_pkg::*;

  // Entry layout: tag code word in the low column, directory code word in the high one
  localparam int unsigned COLUMN_W = 39;
  localparam int unsigned ENTRY_W = 2 * COLUMN_W;
  localparam int unsigned DIR_DATA_W = 32;
  localparam int unsigned CHECK_W = 6;
  localparam int unsigned SYNDROME_W = CHECK_W + 1;
  localparam int unsigned TAG_CODE_W = SF_TAG_W + SYNDROME_W;
  localparam int unsigned DIR_CODE_W = DIR_DATA_W + SYNDROME_W;

  localparam int unsigned OP_QUEUE_DEPTH = 8;
  localparam int unsigned WR_QUEUE_DEPTH = 4;
  localparam int unsigned ERR_QUEUE_DEPTH = 4;
  localparam int unsigned OP_PUSHES = 3;

  typedef logic [BANK_SET_W-1:0] bank_set_t;
  typedef logic [ENTRY_W-1:0] sf_word_t;
  typedef logic [SYNDROME_W-1:0] syndrome_t;
  typedef logic [SF_WAYS-1:0] way_mask_t;

  typedef enum logic {
    OP_LOOKUP = 1'b0,
    OP_RMW    = 1'b1
  } sf_op_kind_e;

  typedef struct packed {
    sf_op_kind_e kind;
    hid_t        hid;
    line_addr_t  line;
    logic        alloc;
    agent_t      agent;
  } sf_op_t;

  // Pass of the operation in the tag-compare stage
  typedef enum logic [1:0] {
    PASS_NORMAL  = 2'd0,
    PASS_CAPTURE = 2'd1,
    PASS_CORRECT = 2'd2
  } sf_pass_e;

  typedef enum logic [1:0] {
    FAULT_NONE       = 2'd0,
    FAULT_SINGLE     = 2'd1,
    FAULT_DIR_DOUBLE = 2'd2,
    FAULT_TAG_DOUBLE = 2'd3
  } sf_fault_e;

  // Error injection request, as the register block holds it
  typedef struct packed {
    sf_index_t set;
    way_t      way;
    sf_word_t  flip;
  } sf_inject_t;

endpackage
