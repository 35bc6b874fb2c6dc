// APB4 register block with the error log, interrupt, error injection and event counters
//
// Error events, retire pulses and counter events are registered on entry,
// with no logic in front of the flops, before they update the log, the
// interrupt causes and the counters. An access completes in its access phase,
// with read data and the error response registered in the cycle before. The
// injection request holds from ARM until the snoop filter applies it, so the
// injection registers ignore writes meanwhile.
module sph_regs
  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_sf_pkg::*;
  import sph_regs_pkg::*;
#(
    parameter int unsigned NUM_ERR_SOURCES = 11
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4, whose protection type and low address bits are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [APB_ADDR_W-1:0] apb_paddr_i,
    input  logic [           2:0] apb_pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [APB_DATA_W-1:0] apb_pwdata_i,
    input  logic [           3:0] apb_pstrb_i,
    output logic                  apb_pready_o,
    output logic [APB_DATA_W-1:0] apb_prdata_o,
    output logic                  apb_pslverr_o,

    // Status
    input logic init_done_i,
    input logic retire_i,

    // Error events, index 0 first in the log when several arrive together
    input logic       [NUM_ERR_SOURCES-1:0] err_valid_i,
    input err_event_t [NUM_ERR_SOURCES-1:0] err_i,

    input perf_event_t event_i,

    output logic spec_enable_o,
    output logic stash_enable_o,

    // Error injection into the snoop filter
    output logic       inj_valid_o,
    input  logic       inj_ready_i,
    output sf_inject_t inj_o,

    output logic irq_o
);

  `include "sph_assert.svh"

  localparam int unsigned SOURCE_CNT_W = $clog2(NUM_ERR_SOURCES + 1);
  localparam int unsigned SINGLE_COUNT_W = 32;
  localparam int unsigned SINGLE_HIGH_W = SINGLE_COUNT_W - SOURCE_CNT_W;
  localparam int unsigned COUNTER_INDEX_W = $clog2(NUM_COUNTERS);
  localparam logic [COLUMN_W-1:0] TAG_CODE_BITS = COLUMN_W'((64'd1 << TAG_CODE_W) - 1);

  // Registered inputs
  logic [NUM_ERR_SOURCES-1:0] err_valid_q;
  err_event_t [NUM_ERR_SOURCES-1:0] err_q;
  err_event_t [NUM_ERR_SOURCES-1:0] err_masked;
  perf_event_t event_q;
  logic retire_q;

  // APB decode
  reg_offset_t offset;
  logic access;
  logic listed;
  logic read_only;
  logic write_only;
  logic access_error;
  logic access_error_q;
  logic counter_hit;
  logic [COUNTER_INDEX_W-1:0] counter_index;
  logic transfer_open;
  logic write_enable;
  reg_data_t byte_mask;
  reg_data_t read_data;
  reg_data_t read_data_q;

  // Register writes and actions
  logic write_ctrl;
  logic write_int_enable;
  logic write_int_status;
  logic write_log_ctrl;
  logic write_inject_ctrl;
  logic write_tag_mask0;
  logic write_tag_mask1;
  logic write_dir_mask0;
  logic write_dir_mask1;
  logic counter_clear;
  logic log_pop;
  logic overflow_clear;

  // Control and interrupt
  logic spec_enable_q, spec_enable_d;
  logic stash_enable_q, stash_enable_d;
  logic [INT_W-1:0] int_enable_q, int_enable_d;
  logic [INT_W-1:0] int_status_q, int_status_d;
  logic [INT_W-1:0] int_raise;
  logic irq_q;

  // Status and error counts
  logic [RETIRED_WAYS_W-1:0] retired_q, retired_d;
  logic [SINGLE_COUNT_W-1:0] single_count_q, single_count_d;
  logic single_carry_q, single_carry_d;
  logic [SINGLE_HIGH_W-1:0] single_high_q;
  logic [SOURCE_CNT_W-1:0] single_low_q;
  logic [SINGLE_HIGH_W-1:0] single_high;
  logic single_high_full;
  logic [SOURCE_CNT_W-1:0] single_events;

  // Error log
  logic log_empty;
  err_event_t log_head;
  logic [ERR_LOG_LEVEL_W-1:0] log_level;
  logic log_lost;
  logic [ERR_LOG_OVERFLOW_W-1:0] log_overflow;

  // Injection
  logic inject_arm_q, inject_arm_d;
  sf_index_t inject_set_q, inject_set_d;
  way_t inject_way_q, inject_way_d;
  inject_mask_t tag_mask_q, tag_mask_d;
  inject_mask_t dir_mask_q, dir_mask_d;

  // Event counters
  logic [COUNTER_W-1:0] counter_q  [NUM_COUNTERS];
  logic [COUNTER_W-1:0] counter_inc[NUM_COUNTERS];

  // Input registers. The sources drive their events late in the cycle, so
  // nothing is decoded before these flops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= '0;
      event_q <= '0;
      retire_q <= 1'b0;
    end else begin
      err_valid_q <= err_valid_i;
      event_q <= event_i;
      retire_q <= retire_i;
    end
  end

  always_ff @(posedge clk_i) begin
    err_q <= err_i;
  end

  // Record fields that the class does not use read zero
  always_comb begin
    for (int s = 0; s < NUM_ERR_SOURCES; s++) begin
      err_masked[s] = err_q[s];
      if (!class_has_way(err_q[s].class_)) begin
        err_masked[s].way = '0;
      end
      if (!class_has_agent(err_q[s].class_)) begin
        err_masked[s].agent = '0;
      end
    end
  end

  // Corrected errors
  always_comb begin
    single_events = '0;
    for (int s = 0; s < NUM_ERR_SOURCES; s++) begin
      single_events = single_events
          + SOURCE_CNT_W'(err_valid_q[s] && err_q[s].class_ == ERR_SF_SINGLE);
    end
  end

  // APB access decode
  assign offset = {apb_paddr_i[APB_ADDR_W-1:2], 2'b00};
  assign access = apb_psel_i && apb_penable_i;

  // The counters sit in one aligned block, so the low offset bits index them.
  // The block is rounded up to a power of two, and its unused tail is unlisted.
  assign counter_hit = offset >= OFFSET_COUNTERS
      && offset < OFFSET_COUNTERS + reg_offset_t'(4 * NUM_COUNTERS);
  assign counter_index = offset[2+:COUNTER_INDEX_W];

  always_comb begin
    listed = 1'b1;
    read_only = 1'b0;
    write_only = 1'b0;
    unique case (offset)
      OFFSET_ID, OFFSET_CONFIG0, OFFSET_CONFIG1, OFFSET_STATUS, OFFSET_ERR_LOG_STATUS,
      OFFSET_ERR_REC0, OFFSET_ERR_REC1, OFFSET_ERR_REC2, OFFSET_SF_SINGLE_COUNT: begin
        read_only = 1'b1;
      end
      OFFSET_ERR_LOG_CTRL: begin
        write_only = 1'b1;
      end
      OFFSET_CTRL, OFFSET_INT_ENABLE, OFFSET_INT_STATUS, OFFSET_INJECT_CTRL,
      OFFSET_INJECT_TAG_MASK0, OFFSET_INJECT_TAG_MASK1, OFFSET_INJECT_DIR_MASK0,
      OFFSET_INJECT_DIR_MASK1: begin
        read_only = 1'b0;
      end
      default: begin
        listed = counter_hit;
        read_only = 1'b1;
      end
    endcase
  end

  assign access_error = !listed || (apb_pwrite_i && read_only) || (!apb_pwrite_i && write_only);
  assign write_enable = access && apb_pwrite_i;

  always_comb begin
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      byte_mask[b*8+:8] = {8{apb_pstrb_i[b]}};
    end
  end

  assign write_ctrl = write_enable && offset == OFFSET_CTRL;
  assign write_int_enable = write_enable && offset == OFFSET_INT_ENABLE;
  assign write_int_status = write_enable && offset == OFFSET_INT_STATUS;
  assign write_log_ctrl = write_enable && offset == OFFSET_ERR_LOG_CTRL;
  assign write_inject_ctrl = write_enable && offset == OFFSET_INJECT_CTRL && !inject_arm_q;
  assign write_tag_mask0 = write_enable && offset == OFFSET_INJECT_TAG_MASK0 && !inject_arm_q;
  assign write_tag_mask1 = write_enable && offset == OFFSET_INJECT_TAG_MASK1 && !inject_arm_q;
  assign write_dir_mask0 = write_enable && offset == OFFSET_INJECT_DIR_MASK0 && !inject_arm_q;
  assign write_dir_mask1 = write_enable && offset == OFFSET_INJECT_DIR_MASK1 && !inject_arm_q;

  assign counter_clear = write_ctrl && byte_mask[CTRL_COUNTER_CLEAR_BIT]
      && apb_pwdata_i[CTRL_COUNTER_CLEAR_BIT];
  assign log_pop = write_log_ctrl && byte_mask[ERR_LOG_POP_BIT] && apb_pwdata_i[ERR_LOG_POP_BIT];
  assign overflow_clear = write_log_ctrl && byte_mask[ERR_LOG_CLEAR_OVERFLOW_BIT]
      && apb_pwdata_i[ERR_LOG_CLEAR_OVERFLOW_BIT];

  // Control
  always_comb begin
    spec_enable_d = spec_enable_q;
    if (write_ctrl && byte_mask[CTRL_SPEC_READ_EN_BIT]) begin
      spec_enable_d = apb_pwdata_i[CTRL_SPEC_READ_EN_BIT];
    end
    stash_enable_d = stash_enable_q;
    if (write_ctrl && byte_mask[CTRL_STASH_EN_BIT]) begin
      stash_enable_d = apb_pwdata_i[CTRL_STASH_EN_BIT];
    end
  end

  // Interrupt causes. A cause raised in the cycle of its W1C write stays set.
  always_comb begin
    int_raise = '0;
    for (int s = 0; s < NUM_ERR_SOURCES; s++) begin
      if (err_valid_q[s] && int'(err_q[s].class_) < NUM_ERR_CLASSES) begin
        int_raise[err_q[s].class_] = 1'b1;
      end
    end
    int_raise[INT_LOG_OVERFLOW_BIT] = log_lost;
  end

  always_comb begin
    int_enable_d = int_enable_q;
    if (write_int_enable) begin
      int_enable_d = INT_WRITABLE & ((int_enable_q & ~byte_mask[INT_W-1:0])
          | (apb_pwdata_i[INT_W-1:0] & byte_mask[INT_W-1:0]));
    end
    int_status_d = int_status_q;
    if (write_int_status) begin
      int_status_d = int_status_q & ~(apb_pwdata_i[INT_W-1:0] & byte_mask[INT_W-1:0]);
    end
    int_status_d = int_status_d | int_raise;
  end

  // Retired ways and corrected errors, both saturating
  always_comb begin
    logic [RETIRED_WAYS_W:0] retired_sum;

    retired_sum = {1'b0, retired_q} + (RETIRED_WAYS_W + 1)'(retire_q);
    retired_d   = retired_sum[RETIRED_WAYS_W] ? '1 : retired_sum[RETIRED_WAYS_W-1:0];
  end

  // The corrected errors of a cycle arrive late, after the class decode, so
  // only the low bits of the count add them. The count keeps the carry out of
  // its low bits in single_carry_q and adds it to the high bits in the next
  // cycle, so its value is {single_high, single_low_q}. Saturation is decided
  // from the flops alone. The clear comes late from the APB inputs, so it only
  // picks between the sum and this cycle's events, which never saturate on
  // their own. The error log keeps OVERFLOW in the same way.
  assign {single_high_q, single_low_q} = single_count_q;
  assign single_high = single_high_q + SINGLE_HIGH_W'(single_carry_q);
  assign single_high_full = single_carry_q ? single_high_q == SINGLE_HIGH_W'('1) - 1'b1 :
      single_high_q == SINGLE_HIGH_W'('1);

  always_comb begin
    logic [SOURCE_CNT_W:0] low_sum;

    low_sum = {1'b0, single_low_q} + {1'b0, single_events};
    single_count_d = {single_high, low_sum[SOURCE_CNT_W-1:0]};
    single_carry_d = low_sum[SOURCE_CNT_W];
    if (low_sum[SOURCE_CNT_W] && single_high_full) begin
      single_count_d = '1;
      single_carry_d = 1'b0;
    end
    if (counter_clear) begin
      single_count_d = SINGLE_COUNT_W'(single_events);
      single_carry_d = 1'b0;
    end
  end

  // Injection target and masks
  always_comb begin
    reg_data_t merged;

    inject_arm_d = inject_arm_q;
    inject_set_d = inject_set_q;
    inject_way_d = inject_way_q;
    tag_mask_d   = tag_mask_q;
    dir_mask_d   = dir_mask_q;

    if (inject_arm_q && inj_ready_i) begin
      inject_arm_d = 1'b0;
    end

    merged = '0;
    if (write_inject_ctrl) begin
      merged = (reg_data_t'({inject_way_q, inject_set_q, 3'b000, inject_arm_q}) & ~byte_mask)
          | (apb_pwdata_i & byte_mask);
      inject_arm_d = merged[INJECT_ARM_BIT];
      inject_set_d = merged[INJECT_SET_LSB+:SF_INDEX_W];
      inject_way_d = merged[INJECT_WAY_LSB+:WAY_W];
    end
    if (write_tag_mask0) begin
      tag_mask_d[INJECT_MASK_LO_W-1:0] = (tag_mask_q[INJECT_MASK_LO_W-1:0] & ~byte_mask)
          | (apb_pwdata_i & byte_mask);
    end
    if (write_tag_mask1) begin
      tag_mask_d[COLUMN_W-1:INJECT_MASK_LO_W] = (tag_mask_q[COLUMN_W-1:INJECT_MASK_LO_W]
          & ~byte_mask[INJECT_MASK_HI_W-1:0]) | (apb_pwdata_i[INJECT_MASK_HI_W-1:0]
          & byte_mask[INJECT_MASK_HI_W-1:0]);
    end
    if (write_dir_mask0) begin
      dir_mask_d[INJECT_MASK_LO_W-1:0] = (dir_mask_q[INJECT_MASK_LO_W-1:0] & ~byte_mask)
          | (apb_pwdata_i & byte_mask);
    end
    if (write_dir_mask1) begin
      dir_mask_d[COLUMN_W-1:INJECT_MASK_LO_W] = (dir_mask_q[COLUMN_W-1:INJECT_MASK_LO_W]
          & ~byte_mask[INJECT_MASK_HI_W-1:0]) | (apb_pwdata_i[INJECT_MASK_HI_W-1:0]
          & byte_mask[INJECT_MASK_HI_W-1:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_enable_q <= CTRL_SPEC_READ_EN_RESET;
      stash_enable_q <= CTRL_STASH_EN_RESET;
      int_enable_q <= INT_ENABLE_RESET;
      int_status_q <= '0;
      irq_q <= 1'b0;
      retired_q <= '0;
      single_count_q <= '0;
      single_carry_q <= 1'b0;
      inject_arm_q <= 1'b0;
      inject_set_q <= '0;
      inject_way_q <= '0;
      tag_mask_q <= '0;
      dir_mask_q <= '0;
    end else begin
      spec_enable_q <= spec_enable_d;
      stash_enable_q <= stash_enable_d;
      int_enable_q <= int_enable_d;
      int_status_q <= int_status_d;
      irq_q <= (int_status_d & int_enable_d) != '0;
      retired_q <= retired_d;
      single_count_q <= single_count_d;
      single_carry_q <= single_carry_d;
      inject_arm_q <= inject_arm_d;
      inject_set_q <= inject_set_d;
      inject_way_q <= inject_way_d;
      tag_mask_q <= tag_mask_d;
      dir_mask_q <= dir_mask_d;
    end
  end

  // Event counters. A clear keeps the events of its own cycle, and the
  // speculative-drop event is a count, not a bit.
  always_comb begin
    counter_inc[COUNTER_REQUESTS] = COUNTER_W'(event_q.request);
    counter_inc[COUNTER_RETRIES] = COUNTER_W'(event_q.retry);
    counter_inc[COUNTER_SNOOPS] = COUNTER_W'(event_q.snoop);
    counter_inc[COUNTER_MEM_READS] = COUNTER_W'(event_q.mem_read);
    counter_inc[COUNTER_SPEC_DROPPED] = COUNTER_W'(event_q.spec_dropped);
    counter_inc[COUNTER_MEM_WRITES] = COUNTER_W'(event_q.mem_write);
    counter_inc[COUNTER_EVICTIONS] = COUNTER_W'(event_q.eviction);
    counter_inc[COUNTER_BACK_INVAL] = COUNTER_W'(event_q.back_inval);
    counter_inc[COUNTER_STASH_ACCEPTED] = COUNTER_W'(event_q.stash_accepted);
    counter_inc[COUNTER_STASH_DECLINED] = COUNTER_W'(event_q.stash_declined);
    counter_inc[COUNTER_STASH_DROPPED] = COUNTER_W'(event_q.stash_dropped);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        counter_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        counter_q[c] <= counter_clear ? counter_inc[c] : counter_q[c] + counter_inc[c];
      end
    end
  end

  // Error log
  sph_err_log #(
      .NUM_SOURCES(NUM_ERR_SOURCES),
      .DEPTH      (ERR_LOG_DEPTH),
      .OVERFLOW_W (ERR_LOG_OVERFLOW_W)
  ) u_err_log (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (err_valid_q),
      .record_i        (err_masked),
      .pop_i           (log_pop),
      .clear_overflow_i(overflow_clear),
      .empty_o         (log_empty),
      .head_o          (log_head),
      .level_o         (log_level),
      .lost_o          (log_lost),
      .overflow_o      (log_overflow)
  );

  // Read data, zero for ERR_LOG_CTRL and unlisted offsets
  always_comb begin
    read_data = '0;
    unique case (offset)
      OFFSET_ID: read_data = ID_VALUE;
      OFFSET_CONFIG0: read_data = CONFIG0_VALUE;
      OFFSET_CONFIG1: read_data = CONFIG1_VALUE;
      OFFSET_CTRL: begin
        read_data[CTRL_SPEC_READ_EN_BIT] = spec_enable_q;
        read_data[CTRL_STASH_EN_BIT] = stash_enable_q;
      end
      OFFSET_STATUS: begin
        read_data[STATUS_INIT_DONE_BIT] = init_done_i;
        read_data[STATUS_RETIRED_WAYS_LSB+:RETIRED_WAYS_W] = retired_q;
      end
      OFFSET_INT_ENABLE: read_data[INT_W-1:0] = int_enable_q;
      OFFSET_INT_STATUS: read_data[INT_W-1:0] = int_status_q;
      OFFSET_ERR_LOG_STATUS: begin
        read_data[ERR_LOG_LEVEL_W-1:0] = log_level;
        read_data[ERR_LOG_OVERFLOW_LSB+:ERR_LOG_OVERFLOW_W] = log_overflow;
      end
      OFFSET_ERR_REC0: begin
        if (!log_empty) begin
          read_data[REC0_CLASS_LSB+:$bits(err_class_e)] = log_head.class_;
          read_data[REC0_SET_LSB+:SF_INDEX_W] = log_head.set;
          read_data[REC0_WAY_LSB+:WAY_W] = log_head.way;
          read_data[REC0_AGENT_LSB+:AGENT_W] = log_head.agent;
          read_data[REC0_VALID_BIT] = 1'b1;
        end
      end
      OFFSET_ERR_REC1: begin
        if (!log_empty) begin
          read_data = log_head.line[REC1_LINE_W-1:0];
        end
      end
      OFFSET_ERR_REC2: begin
        if (!log_empty) begin
          read_data[REC2_LINE_W-1:0] = log_head.line[LINE_ADDR_W-1:REC1_LINE_W];
        end
      end
      OFFSET_SF_SINGLE_COUNT: read_data = {single_high, single_low_q};
      OFFSET_INJECT_CTRL: begin
        read_data[INJECT_ARM_BIT] = inject_arm_q;
        read_data[INJECT_SET_LSB+:SF_INDEX_W] = inject_set_q;
        read_data[INJECT_WAY_LSB+:WAY_W] = inject_way_q;
      end
      OFFSET_INJECT_TAG_MASK0: read_data = tag_mask_q[INJECT_MASK_LO_W-1:0];
      OFFSET_INJECT_TAG_MASK1: begin
        read_data[INJECT_MASK_HI_W-1:0] = tag_mask_q[COLUMN_W-1:INJECT_MASK_LO_W];
      end
      OFFSET_INJECT_DIR_MASK0: read_data = dir_mask_q[INJECT_MASK_LO_W-1:0];
      OFFSET_INJECT_DIR_MASK1: begin
        read_data[INJECT_MASK_HI_W-1:0] = dir_mask_q[COLUMN_W-1:INJECT_MASK_LO_W];
      end
      // The counter block is not a power of two long, so each counter is
      // picked by its own compare and no index reads past the array
      default: begin
        for (int c = 0; c < NUM_COUNTERS; c++) begin
          if (counter_hit && counter_index == COUNTER_INDEX_W'(c)) begin
            read_data = counter_q[c];
          end
        end
      end
    endcase
  end

  // Response, sampled in every cycle in which the transfer is still open and
  // cleared in every other cycle, so that the response ports are driven from
  // these flops and no APB input reaches them. The flops have no reset, so
  // that an access held across the end of a reset has its response in the
  // first cycle after it.
  assign transfer_open = apb_psel_i && !(access && apb_pready_o);

  always_ff @(posedge clk_i) begin
    read_data_q <= (transfer_open && !apb_pwrite_i) ? read_data : '0;
    access_error_q <= transfer_open && access_error;
  end

  // The ready follows the reset itself, so an access waits while the block
  // is in reset and completes from the first cycle after it.
  assign apb_pready_o = rst_ni;
  assign apb_prdata_o = read_data_q;
  assign apb_pslverr_o = rst_ni && access_error_q;

  assign spec_enable_o = spec_enable_q;
  assign stash_enable_o = stash_enable_q;
  assign irq_o = irq_q;

  // Injection request, without the mask bits above the tag code word
  assign inj_valid_o = inject_arm_q;
  assign inj_o.set = inject_set_q;
  assign inj_o.way = inject_way_q;
  assign inj_o.flip = {dir_mask_q, tag_mask_q & TAG_CODE_BITS};

  if (int'(OFFSET_COUNTERS) % (4 << COUNTER_INDEX_W) != 0) begin : g_counter_block_check
    $error("sph_regs: the counter block must be aligned to its power-of-two size");
  end

  // APB protocol
`ifndef SYNTHESIS
  logic [APB_ADDR_W+3:0] apb_control;
  logic [APB_DATA_W+3:0] apb_write_data;

  assign apb_control = {apb_paddr_i, apb_pwrite_i, apb_pprot_i};
  assign apb_write_data = {apb_pwdata_i, apb_pstrb_i};
`endif

  `SPH_ASSERT(apb_enable_with_select_a, apb_penable_i |-> apb_psel_i, clk_i, rst_ni)
  `SPH_ASSERT(apb_setup_then_access_a,
              apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i, clk_i, rst_ni)
  `SPH_ASSERT(apb_access_after_setup_a, apb_psel_i && apb_penable_i |-> $past(transfer_open),
              clk_i, rst_ni)
  `SPH_ASSERT(apb_control_stable_a, transfer_open |=> $stable(apb_control), clk_i, rst_ni)
  `SPH_ASSERT(apb_write_data_stable_a, transfer_open && apb_pwrite_i |=> $stable(apb_write_data),
              clk_i, rst_ni)
  `SPH_ASSERT(apb_outputs_known_a, !$isunknown({apb_pready_o, apb_pslverr_o}), clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(apb_read_data_known_a, apb_prdata_o, clk_i, rst_ni)

  // Injection handshake
  `SPH_ASSERT_STABLE(inj_stable_a, inj_valid_o, inj_ready_i, inj_o, clk_i, rst_ni)
  `SPH_ASSERT(inj_ready_when_valid_a, inj_ready_i |-> inj_valid_o, clk_i, rst_ni)

  // Interrupt and error log
  `SPH_ASSERT(irq_follows_causes_a, irq_o == ((int_status_q & int_enable_q) != '0), clk_i, rst_ni)
  `SPH_ASSERT(level_matches_empty_a, log_empty == (log_level == '0), clk_i, rst_ni)
  `SPH_ASSERT(lost_sets_overflow_a, log_lost |=> int_status_q[INT_LOG_OVERFLOW_BIT], clk_i, rst_ni)

endmodule
