// Register map of the APB port: offsets, fields and reset values
package sph_regs_pkg;

  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_sf_pkg::*;

  typedef logic [APB_ADDR_W-1:0] reg_offset_t;
  typedef logic [APB_DATA_W-1:0] reg_data_t;

  // Offsets in bytes
  localparam reg_offset_t OFFSET_ID = 12'h000;
  localparam reg_offset_t OFFSET_CONFIG0 = 12'h004;
  localparam reg_offset_t OFFSET_CONFIG1 = 12'h008;
  localparam reg_offset_t OFFSET_CTRL = 12'h010;
  localparam reg_offset_t OFFSET_STATUS = 12'h014;
  localparam reg_offset_t OFFSET_INT_ENABLE = 12'h018;
  localparam reg_offset_t OFFSET_INT_STATUS = 12'h01C;
  localparam reg_offset_t OFFSET_ERR_LOG_STATUS = 12'h020;
  localparam reg_offset_t OFFSET_ERR_LOG_CTRL = 12'h024;
  localparam reg_offset_t OFFSET_ERR_REC0 = 12'h028;
  localparam reg_offset_t OFFSET_ERR_REC1 = 12'h02C;
  localparam reg_offset_t OFFSET_ERR_REC2 = 12'h030;
  localparam reg_offset_t OFFSET_SF_SINGLE_COUNT = 12'h040;
  localparam reg_offset_t OFFSET_INJECT_CTRL = 12'h050;
  localparam reg_offset_t OFFSET_INJECT_TAG_MASK0 = 12'h054;
  localparam reg_offset_t OFFSET_INJECT_TAG_MASK1 = 12'h058;
  localparam reg_offset_t OFFSET_INJECT_DIR_MASK0 = 12'h05C;
  localparam reg_offset_t OFFSET_INJECT_DIR_MASK1 = 12'h060;
  localparam reg_offset_t OFFSET_COUNTERS = 12'h080;

  // Event counters, in the order of their offsets from OFFSET_COUNTERS
  typedef enum logic [3:0] {
    COUNTER_REQUESTS       = 4'd0,
    COUNTER_RETRIES        = 4'd1,
    COUNTER_SNOOPS         = 4'd2,
    COUNTER_MEM_READS      = 4'd3,
    COUNTER_SPEC_DROPPED   = 4'd4,
    COUNTER_MEM_WRITES     = 4'd5,
    COUNTER_EVICTIONS      = 4'd6,
    COUNTER_BACK_INVAL     = 4'd7,
    COUNTER_STASH_ACCEPTED = 4'd8,
    COUNTER_STASH_DECLINED = 4'd9,
    COUNTER_STASH_DROPPED  = 4'd10
  } counter_e;

  localparam int unsigned NUM_COUNTERS = 11;
  localparam int unsigned COUNTER_W = 32;

  // ID
  localparam reg_data_t ID_VALUE = 32'h5348_0100;

  // CTRL
  localparam int unsigned CTRL_SPEC_READ_EN_BIT = 0;
  localparam int unsigned CTRL_COUNTER_CLEAR_BIT = 1;
  localparam int unsigned CTRL_STASH_EN_BIT = 2;
  localparam logic CTRL_SPEC_READ_EN_RESET = 1'b1;
  localparam logic CTRL_STASH_EN_RESET = 1'b1;

  // STATUS
  localparam int unsigned STATUS_INIT_DONE_BIT = 0;
  localparam int unsigned STATUS_RETIRED_WAYS_LSB = 16;
  localparam int unsigned RETIRED_WAYS_W = 16;

  // INT_ENABLE and INT_STATUS
  localparam int unsigned NUM_ERR_CLASSES = 7;
  localparam int unsigned INT_LOG_OVERFLOW_BIT = 8;
  localparam int unsigned INT_W = INT_LOG_OVERFLOW_BIT + 1;
  localparam logic [INT_W-1:0] INT_WRITABLE = 9'h17F;
  localparam logic [INT_W-1:0] INT_ENABLE_RESET = 9'h17E;

  // ERR_LOG_STATUS and ERR_LOG_CTRL
  localparam int unsigned ERR_LOG_DEPTH = 8;
  localparam int unsigned ERR_LOG_LEVEL_W = $clog2(ERR_LOG_DEPTH + 1);
  localparam int unsigned ERR_LOG_OVERFLOW_LSB = 16;
  localparam int unsigned ERR_LOG_OVERFLOW_W = 16;
  localparam int unsigned ERR_LOG_POP_BIT = 0;
  localparam int unsigned ERR_LOG_CLEAR_OVERFLOW_BIT = 1;

  // ERR_REC0 to ERR_REC2
  localparam int unsigned REC0_CLASS_LSB = 0;
  localparam int unsigned REC0_SET_LSB = 4;
  localparam int unsigned REC0_WAY_LSB = 16;
  localparam int unsigned REC0_AGENT_LSB = 20;
  localparam int unsigned REC0_VALID_BIT = 31;
  localparam int unsigned REC1_LINE_W = 32;
  localparam int unsigned REC2_LINE_W = LINE_ADDR_W - REC1_LINE_W;

  // INJECT_CTRL and the masks
  localparam int unsigned INJECT_ARM_BIT = 0;
  localparam int unsigned INJECT_SET_LSB = 4;
  localparam int unsigned INJECT_WAY_LSB = 16;
  localparam int unsigned INJECT_MASK_LO_W = 32;
  localparam int unsigned INJECT_MASK_HI_W = COLUMN_W - INJECT_MASK_LO_W;

  typedef logic [COLUMN_W-1:0] inject_mask_t;

  // CONFIG0 and CONFIG1, from the build parameters
  localparam reg_data_t CONFIG0_VALUE = {
    4'(BUILD_ID), 4'(SF_BANKS), 8'(SF_WAYS), 8'(NUM_TRACKERS), 8'(NUM_AGENTS)
  };
  localparam reg_data_t CONFIG1_VALUE = {
    8'(WB_ENTRIES), 3'(NUM_BI_SLOTS), 1'(SF_POINTER_MODE), 4'(SLICE_BITS), 16'(SF_SETS)
  };

  // Error classes that fill the WAY and AGENT fields of a record
  function automatic logic class_has_way(err_class_e class_);
    return class_ == ERR_SF_SINGLE || class_ == ERR_SF_DIR_DOUBLE || class_ == ERR_SF_TAG_DOUBLE;
  endfunction

  function automatic logic class_has_agent(err_class_e class_);
    return class_ == ERR_PROTOCOL;
  endfunction

endpackage
