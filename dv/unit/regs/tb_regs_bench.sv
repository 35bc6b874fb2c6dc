// Register block testbench at one number of error sources, against a register
// model written from the register map
module tb_regs_bench #(
    parameter int unsigned NUM_SOURCES = 6
) (
    output bit done_o,
    output int unsigned errors_o
);

  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_sf_pkg::*;

  localparam int unsigned LOG_DEPTH = 8;
  localparam int unsigned FIRST_CYCLE_KEPT = (NUM_SOURCES < LOG_DEPTH) ? NUM_SOURCES : LOG_DEPTH;
  localparam int unsigned NUM_CLASSES = 7;
  localparam int unsigned MAX_CYCLES = 400_000;
  localparam int unsigned RANDOM_CYCLES = 60_000;

  // Register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CONFIG0 = 12'h004;
  localparam logic [11:0] REG_CONFIG1 = 12'h008;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h014;
  localparam logic [11:0] REG_INT_ENABLE = 12'h018;
  localparam logic [11:0] REG_INT_STATUS = 12'h01C;
  localparam logic [11:0] REG_ERR_LOG_STATUS = 12'h020;
  localparam logic [11:0] REG_ERR_LOG_CTRL = 12'h024;
  localparam logic [11:0] REG_ERR_REC0 = 12'h028;
  localparam logic [11:0] REG_ERR_REC1 = 12'h02C;
  localparam logic [11:0] REG_ERR_REC2 = 12'h030;
  localparam logic [11:0] REG_SF_SINGLE_COUNT = 12'h040;
  localparam logic [11:0] REG_INJECT_CTRL = 12'h050;
  localparam logic [11:0] REG_INJECT_TAG_MASK0 = 12'h054;
  localparam logic [11:0] REG_INJECT_TAG_MASK1 = 12'h058;
  localparam logic [11:0] REG_INJECT_DIR_MASK0 = 12'h05C;
  localparam logic [11:0] REG_INJECT_DIR_MASK1 = 12'h060;
  localparam logic [11:0] REG_CNT_FIRST = 12'h080;
  localparam logic [11:0] REG_CNT_LAST = 12'h0A8;
  localparam logic [11:0] REG_CNT_STASH_ACCEPTED = 12'h0A0;
  localparam logic [11:0] REG_CNT_STASH_DECLINED = 12'h0A4;
  localparam logic [11:0] REG_CNT_STASH_DROPPED = 12'h0A8;
  localparam int unsigned NUM_COUNTERS = 11;

  localparam logic [11:0] READ_ONLY_REGS[20] = '{
      REG_ID,
      REG_CONFIG0,
      REG_CONFIG1,
      REG_STATUS,
      REG_ERR_LOG_STATUS,
      REG_ERR_REC0,
      REG_ERR_REC1,
      REG_ERR_REC2,
      REG_SF_SINGLE_COUNT,
      12'h080,
      12'h084,
      12'h088,
      12'h08C,
      12'h090,
      12'h094,
      12'h098,
      12'h09C,
      REG_CNT_STASH_ACCEPTED,
      REG_CNT_STASH_DECLINED,
      REG_CNT_STASH_DROPPED
  };
  localparam logic [11:0] READ_WRITE_REGS[8] = '{
      REG_CTRL,
      REG_INT_ENABLE,
      REG_INT_STATUS,
      REG_INJECT_CTRL,
      REG_INJECT_TAG_MASK0,
      REG_INJECT_TAG_MASK1,
      REG_INJECT_DIR_MASK0,
      REG_INJECT_DIR_MASK1
  };
  localparam logic [11:0] UNLISTED_REGS[16] = '{
      12'h00C,
      12'h034,
      12'h038,
      12'h03C,
      12'h044,
      12'h048,
      12'h04C,
      12'h064,
      12'h07C,
      12'h0AC,
      12'h0B0,
      12'h0BC,
      12'h0C0,
      12'h100,
      12'h800,
      12'hFFC
  };

  // Values from the register map
  localparam logic [31:0] ID_VALUE = 32'h5348_0100;
  localparam logic [31:0] CONFIG0_VALUE = (BUILD_ID == 0) ? 32'h0410_4020 : 32'h1208_1008;
  localparam logic [31:0] CONFIG1_VALUE = (BUILD_ID == 0) ? 32'h2092_1000 : 32'h1081_1000;
  localparam logic [31:0] CTRL_RESET = 32'h0000_0005;
  localparam logic [31:0] INT_ENABLE_RESET = 32'h0000_017E;
  localparam logic [31:0] INT_FIELDS = 32'h0000_017F;
  localparam int unsigned LOG_OVERFLOW_BIT = 8;
  localparam int unsigned TAG_CODE_BITS = SF_TAG_W + 7;
  localparam int unsigned MASK_W = 39;

  typedef struct packed {
    logic [3:0]  class_;
    logic [11:0] set;
    logic [3:0]  way;
    logic [41:0] line;
    logic [4:0]  agent;
  } record_t;

  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    logic [2:0]  prot;
    bit          wait_release;
    int unsigned tag;
  } apb_txn_t;

  typedef struct {
    bit          error;
    logic [31:0] data;
  } read_t;

  typedef enum int {
    PHASE_IDLE,
    PHASE_SETUP,
    PHASE_ACCESS
  } phase_e;

  logic clk = 1'b0;
  logic rst_n;

  logic [11:0] apb_paddr;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic apb_pready;
  logic [31:0] apb_prdata;
  logic apb_pslverr;
  logic init_done;
  logic retire;
  logic [NUM_SOURCES-1:0] err_valid;
  err_event_t [NUM_SOURCES-1:0] err;
  perf_event_t perf_event;
  logic spec_enable;
  logic stash_enable;
  logic inj_valid;
  logic inj_ready;
  sf_inject_t inj;
  logic irq;

  sph_regs #(
      .NUM_ERR_SOURCES(NUM_SOURCES)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .apb_paddr_i  (apb_paddr),
      .apb_pprot_i  (apb_pprot),
      .apb_psel_i   (apb_psel),
      .apb_penable_i(apb_penable),
      .apb_pwrite_i (apb_pwrite),
      .apb_pwdata_i (apb_pwdata),
      .apb_pstrb_i  (apb_pstrb),
      .apb_pready_o (apb_pready),
      .apb_prdata_o (apb_prdata),
      .apb_pslverr_o(apb_pslverr),
      .init_done_i  (init_done),
      .retire_i     (retire),
      .err_valid_i  (err_valid),
      .err_i        (err),
      .event_i      (perf_event),
      .spec_enable_o(spec_enable),
      .stash_enable_o(stash_enable),
      .inj_valid_o  (inj_valid),
      .inj_ready_i  (inj_ready),
      .inj_o        (inj),
      .irq_o        (irq)
  );

  always #5 clk = ~clk;

  int unsigned seed;
  int unsigned errors;
  int unsigned cycle;

  // Register model
  bit model_spec;
  bit model_stash;
  logic [31:0] model_int_enable;
  logic [31:0] model_int_status;
  logic [15:0] model_retired;
  logic [31:0] model_single;
  logic [15:0] model_overflow;
  record_t model_log[$];
  bit model_arm;
  logic [11:0] model_inject_set;
  logic [3:0] model_inject_way;
  logic [MASK_W-1:0] model_tag_mask;
  logic [MASK_W-1:0] model_dir_mask;
  logic [31:0] model_counter[NUM_COUNTERS];
  bit model_irq;

  // Inputs taken by the block at the last edge, applied at the next
  bit pending_valid[NUM_SOURCES];
  err_event_t pending_err[NUM_SOURCES];
  perf_event_t pending_event;
  bit pending_retire;

  // APB driver
  apb_txn_t apb_queue[$];
  apb_txn_t apb_current;
  read_t apb_expected;
  phase_e phase;
  bit apb_completing;
  bit release_now;
  bit last_rst_n;
  int unsigned apb_issued;
  int unsigned apb_completed;
  read_t apb_result[int unsigned];

  // Stimulus controls
  int unsigned reset_request;
  int unsigned err_rate;
  int unsigned event_rate;
  int unsigned retire_rate;
  bit random_apb;
  int unsigned apb_rate;
  int unsigned reset_rate;
  bit inj_respond;
  int unsigned inj_wait;
  bit init_done_value;
  bit directed_pending;
  bit tag_events;
  int unsigned offered_total;
  bit [NUM_SOURCES-1:0] directed_valid;
  err_event_t [NUM_SOURCES-1:0] directed_err;
  bit preload_request;
  bit directed_event_pending;
  perf_event_t directed_event;
  logic [31:0] preload_single;
  logic [31:0] preload_counter;

  // Cover counts
  int unsigned cover_multi_source;
  int unsigned cover_lost;
  int unsigned cover_pop_at_full;
  int unsigned cover_w1c_meets_raise;
  int unsigned cover_clear_meets_event;
  int unsigned cover_inject_write_blocked;
  int unsigned cover_inject_done;
  int unsigned cover_reset_in_transfer;
  int unsigned cover_access_at_release;
  int unsigned cover_setup_at_release;
  int unsigned cover_slverr;
  int unsigned cover_partial_strobe;
  int unsigned cover_overflow_saturated;
  int unsigned cover_retired_saturated;
  int unsigned cover_single_saturated;
  int unsigned cover_counter_wrapped;
  int unsigned cover_irq_rise;

  function automatic void fail(string what);
    errors++;
    $error("%0d sources, cycle %0d: %s", NUM_SOURCES, cycle, what);
  endfunction

  // Model

  function automatic record_t to_record(err_event_t event_in);
    record_t record;
    record = '0;
    record.class_ = event_in.class_;
    record.set = event_in.set;
    record.line = event_in.line;
    if (event_in.class_ inside {ERR_SF_SINGLE, ERR_SF_DIR_DOUBLE, ERR_SF_TAG_DOUBLE}) begin
      record.way = 4'(event_in.way);
    end
    if (event_in.class_ == ERR_PROTOCOL) begin
      record.agent = 5'(event_in.agent);
    end
    return record;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] result;
    result = old;
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) result[b*8+:8] = data[b*8+:8];
    end
    return result;
  endfunction

  function automatic bit is_read_only(logic [11:0] offset);
    foreach (READ_ONLY_REGS[i]) begin
      if (READ_ONLY_REGS[i] == offset) return 1;
    end
    return 0;
  endfunction

  function automatic bit is_read_write(logic [11:0] offset);
    foreach (READ_WRITE_REGS[i]) begin
      if (READ_WRITE_REGS[i] == offset) return 1;
    end
    return 0;
  endfunction

  function automatic read_t model_read(logic [11:0] addr, bit write);
    read_t result;
    logic [11:0] offset;
    offset = {addr[11:2], 2'b00};
    result.error = 0;
    result.data = '0;
    if (offset == REG_ERR_LOG_CTRL) begin
      result.error = !write;
      return result;
    end
    if (!is_read_only(offset) && !is_read_write(offset)) begin
      result.error = 1;
      return result;
    end
    if (write) begin
      result.error = is_read_only(offset);
      return result;
    end
    case (offset)
      REG_ID: result.data = ID_VALUE;
      REG_CONFIG0: result.data = CONFIG0_VALUE;
      REG_CONFIG1: result.data = CONFIG1_VALUE;
      REG_CTRL: result.data = {29'b0, model_stash, 1'b0, model_spec};
      REG_STATUS: result.data = {model_retired, 15'b0, init_done};
      REG_INT_ENABLE: result.data = model_int_enable;
      REG_INT_STATUS: result.data = model_int_status;
      REG_ERR_LOG_STATUS: result.data = {model_overflow, 12'b0, 4'(model_log.size())};
      REG_ERR_REC0: begin
        if (model_log.size() != 0) begin
          result.data = {
            1'b1, 6'b0, model_log[0].agent, model_log[0].way, model_log[0].set, model_log[0].class_
          };
        end
      end
      REG_ERR_REC1: begin
        if (model_log.size() != 0) result.data = model_log[0].line[31:0];
      end
      REG_ERR_REC2: begin
        if (model_log.size() != 0) result.data = {22'b0, model_log[0].line[41:32]};
      end
      REG_SF_SINGLE_COUNT: result.data = model_single;
      REG_INJECT_CTRL: result.data = {12'b0, model_inject_way, model_inject_set, 3'b0, model_arm};
      REG_INJECT_TAG_MASK0: result.data = model_tag_mask[31:0];
      REG_INJECT_TAG_MASK1: result.data = {25'b0, model_tag_mask[38:32]};
      REG_INJECT_DIR_MASK0: result.data = model_dir_mask[31:0];
      REG_INJECT_DIR_MASK1: result.data = {25'b0, model_dir_mask[38:32]};
      default: result.data = model_counter[(offset-REG_CNT_FIRST)/4];
    endcase
    return result;
  endfunction

  function automatic void model_reset();
    model_spec = 1;
    model_stash = 1;
    model_int_enable = INT_ENABLE_RESET;
    model_int_status = '0;
    model_retired = '0;
    model_single = '0;
    model_overflow = '0;
    model_log.delete();
    model_arm = 0;
    model_inject_set = '0;
    model_inject_way = '0;
    model_tag_mask = '0;
    model_dir_mask = '0;
    foreach (model_counter[c]) model_counter[c] = '0;
    model_irq = 0;
    foreach (pending_valid[s]) pending_valid[s] = 0;
    pending_event  = '0;
    pending_retire = 0;
  endfunction

  function automatic logic [31:0] saturating_add(logic [31:0] value, int unsigned add,
                                                 int unsigned width);
    longint unsigned sum;
    longint unsigned limit;
    limit = (64'd1 << width) - 1;
    sum   = longint'(value) + longint'(add);
    return (sum > limit) ? 32'(limit) : 32'(sum);
  endfunction

  // One clock edge of the block, for the inputs driven in this cycle
  task automatic model_step();
    bit counter_clear;
    bit pop;
    bit overflow_clear;
    logic [31:0] w1c;
    logic [31:0] raise;
    int unsigned lost;
    int unsigned singles;
    int unsigned offered;
    int unsigned free_entries;
    logic [11:0] offset;
    logic [31:0] merged;
    bit old_arm;
    int unsigned counter_add[NUM_COUNTERS];

    if (!rst_n) return;

    counter_clear = 0;
    pop = 0;
    overflow_clear = 0;
    w1c = '0;
    old_arm = model_arm;

    // Register write of this cycle
    if (apb_completing && apb_current.write && !model_read(apb_current.addr, 1).error) begin
      offset = {apb_current.addr[11:2], 2'b00};
      if (apb_current.strb != 4'hF) cover_partial_strobe++;
      case (offset)
        REG_CTRL: begin
          if (apb_current.strb[0]) begin
            model_spec = apb_current.data[0];
            counter_clear = apb_current.data[1];
            model_stash = apb_current.data[2];
          end
        end
        REG_INT_ENABLE: begin
          model_int_enable = merge(model_int_enable, apb_current.data, apb_current.strb) &
              INT_FIELDS;
        end
        REG_INT_STATUS: w1c = merge('0, apb_current.data, apb_current.strb) & INT_FIELDS;
        REG_ERR_LOG_CTRL: begin
          if (apb_current.strb[0]) begin
            pop = apb_current.data[0];
            overflow_clear = apb_current.data[1];
          end
        end
        REG_INJECT_CTRL: begin
          if (old_arm) begin
            cover_inject_write_blocked++;
          end else begin
            merged = merge(
                {
                  12'b0, model_inject_way, model_inject_set, 3'b0, model_arm
                },
                apb_current.data,
                apb_current.strb
            );
            model_arm = merged[0];
            model_inject_set = merged[15:4];
            model_inject_way = 4'(merged[16+:WAY_W]);
          end
        end
        REG_INJECT_TAG_MASK0, REG_INJECT_TAG_MASK1, REG_INJECT_DIR_MASK0, REG_INJECT_DIR_MASK1: begin
          if (old_arm) begin
            cover_inject_write_blocked++;
          end else if (offset == REG_INJECT_TAG_MASK0) begin
            model_tag_mask[31:0] = merge(model_tag_mask[31:0], apb_current.data, apb_current.strb);
          end else if (offset == REG_INJECT_TAG_MASK1) begin
            model_tag_mask[38:32] =
                7'(merge(32'(model_tag_mask[38:32]), apb_current.data, apb_current.strb));
          end else if (offset == REG_INJECT_DIR_MASK0) begin
            model_dir_mask[31:0] = merge(model_dir_mask[31:0], apb_current.data, apb_current.strb);
          end else begin
            model_dir_mask[38:32] =
                7'(merge(32'(model_dir_mask[38:32]), apb_current.data, apb_current.strb));
          end
        end
        default: ;
      endcase
    end

    // Injection applied
    if (old_arm && inj_ready) begin
      model_arm = 0;
      cover_inject_done++;
    end

    // Error events enter in source order, into the entries free before this
    // cycle's pop, which removes the head that software saw
    raise = '0;
    lost = 0;
    singles = 0;
    offered = 0;
    free_entries = LOG_DEPTH - model_log.size();
    if (pop && free_entries == 0) begin
      foreach (pending_valid[s]) begin
        if (pending_valid[s]) begin
          cover_pop_at_full++;
          break;
        end
      end
    end
    if (pop && model_log.size() != 0) void'(model_log.pop_front());
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (pending_valid[s]) begin
        offered++;
        if (int'(pending_err[s].class_) < NUM_CLASSES) raise[pending_err[s].class_] = 1'b1;
        if (pending_err[s].class_ == ERR_SF_SINGLE) singles++;
        if (free_entries != 0) begin
          model_log.push_back(to_record(pending_err[s]));
          free_entries--;
        end else begin
          lost++;
        end
      end
    end
    if (offered >= 3) cover_multi_source++;
    if (lost != 0) begin
      raise[LOG_OVERFLOW_BIT] = 1'b1;
      cover_lost++;
    end
    if ((w1c & raise) != '0) cover_w1c_meets_raise++;
    if ((counter_clear && (singles != 0 || pending_event != '0))
        || (overflow_clear && lost != 0)) begin
      cover_clear_meets_event++;
    end

    model_overflow = 16'(saturating_add(overflow_clear ? 32'd0 : 32'(model_overflow), lost, 16));
    if (model_overflow == 16'hFFFF && lost != 0) cover_overflow_saturated++;
    model_int_status = (model_int_status & ~w1c) | raise;
    model_single = saturating_add(counter_clear ? 32'd0 : model_single, singles, 32);
    if (model_single == 32'hFFFF_FFFF && singles != 0) cover_single_saturated++;
    model_retired = 16'(saturating_add(32'(model_retired), pending_retire, 16));
    if (model_retired == 16'hFFFF && pending_retire) cover_retired_saturated++;

    counter_add = '{
        32'(pending_event.request),
        32'(pending_event.retry),
        32'(pending_event.snoop),
        32'(pending_event.mem_read),
        32'(pending_event.spec_dropped),
        32'(pending_event.mem_write),
        32'(pending_event.eviction),
        32'(pending_event.back_inval),
        32'(pending_event.stash_accepted),
        32'(pending_event.stash_declined),
        32'(pending_event.stash_dropped)
    };
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      if (model_counter[c] == 32'hFFFF_FFFF && counter_add[c] != 0 && !counter_clear) begin
        cover_counter_wrapped++;
      end
      model_counter[c] = (counter_clear ? 32'd0 : model_counter[c]) + counter_add[c];
    end

    // Inputs of this cycle
    for (int s = 0; s < NUM_SOURCES; s++) begin
      pending_valid[s] = err_valid[s];
      pending_err[s]   = err[s];
    end
    pending_event  = perf_event;
    pending_retire = retire;

    if (!model_irq && (model_int_status & model_int_enable) != '0) cover_irq_rise++;
    model_irq = (model_int_status & model_int_enable) != '0;
  endtask

  // Checks

  task automatic check_state_outputs();
    logic [COLUMN_W-1:0] tag_flip;
    if (spec_enable !== model_spec)
      fail($sformatf("spec_enable_o %b, expected %b", spec_enable, model_spec));
    if (stash_enable !== model_stash)
      fail($sformatf("stash_enable_o %b, expected %b", stash_enable, model_stash));
    if (!rst_n) begin
      if (irq !== 1'b0) fail("irq_o high in reset");
      if (inj_valid !== 1'b0) fail("inj_valid_o high in reset");
      return;
    end
    if (irq !== model_irq) fail($sformatf("irq_o %b, expected %b", irq, model_irq));
    if (inj_valid !== model_arm)
      fail($sformatf("inj_valid_o %b, expected %b", inj_valid, model_arm));
    if (model_arm) begin
      tag_flip = model_tag_mask & ((COLUMN_W'(1) << TAG_CODE_BITS) - 1);
      if (inj.set !== model_inject_set) fail("inj_o.set differs from INJECT_CTRL.SET");
      if (32'(inj.way) !== 32'(model_inject_way)) fail("inj_o.way differs from INJECT_CTRL.WAY");
      if (inj.flip !== {model_dir_mask, tag_flip}) begin
        fail($sformatf("inj_o.flip %h, expected %h", inj.flip, {model_dir_mask, tag_flip}));
      end
    end
  endtask

  // The response of an access is the register state of the cycle before its
  // access phase ends (the setup phase, or the last cycle of a wait in reset)
  task automatic check_apb_outputs();
    if (!rst_n) begin
      if (apb_pready !== 1'b0) fail("apb_pready_o high in reset");
      if (apb_pslverr !== 1'b0) fail("apb_pslverr_o high in reset");
      if (phase != PHASE_IDLE) begin
        cover_reset_in_transfer++;
        apb_expected = model_read(apb_current.addr, apb_current.write);
      end
      return;
    end
    if (apb_pready !== 1'b1) fail("apb_pready_o low out of reset");
    if (phase == PHASE_SETUP) begin
      apb_expected = model_read(apb_current.addr, apb_current.write);
      return;
    end
    if (phase != PHASE_ACCESS) return;
    if (apb_pslverr !== apb_expected.error) begin
      fail($sformatf(
           "%s of %h: pslverr %b, expected %b",
           apb_current.write ? "write" : "read",
           apb_current.addr,
           apb_pslverr,
           apb_expected.error
           ));
    end
    if (!apb_current.write && apb_prdata !== apb_expected.data) begin
      fail($sformatf("read of %h: %h, expected %h", apb_current.addr, apb_prdata, apb_expected.data
           ));
    end
    if (apb_expected.error) cover_slverr++;
    if (release_now) cover_access_at_release++;
    apb_result[apb_current.tag] = '{error: apb_pslverr, data: apb_prdata};
    apb_completing = 1;
  endtask

  // Stimulus

  function automatic err_event_t random_event();
    err_event_t event_out;
    event_out.class_ = err_class_e'($urandom_range(NUM_CLASSES - 1));
    event_out.set = sf_index_t'($urandom);
    event_out.way = way_t'($urandom);
    event_out.line = {$urandom, $urandom};
    event_out.agent = agent_t'($urandom);
    return event_out;
  endfunction

  function automatic apb_txn_t random_txn();
    apb_txn_t txn;
    int unsigned pick;
    txn.write = $urandom_range(1);
    txn.data = $urandom;
    txn.strb = ($urandom_range(9) < 6) ? 4'hF : 4'($urandom);
    txn.prot = 3'($urandom);
    txn.wait_release = 0;
    pick = $urandom_range(99);
    if (pick < 40) begin
      txn.addr = READ_ONLY_REGS[$urandom_range($size(READ_ONLY_REGS) - 1)];
    end else if (pick < 70) begin
      txn.addr = READ_WRITE_REGS[$urandom_range(7)];
    end else if (pick < 85) begin
      txn.addr  = REG_ERR_LOG_CTRL;
      txn.write = $urandom_range(9) != 0;
    end else if (pick < 95) begin
      txn.addr = UNLISTED_REGS[$urandom_range($size(UNLISTED_REGS) - 1)];
    end else begin
      txn.addr = 12'($urandom);
    end
    txn.addr[1:0] = 2'($urandom);
    if (txn.addr[11:2] == REG_CTRL[11:2]) txn.data[1] = $urandom_range(15) == 0;
    if (txn.addr[11:2] == REG_CTRL[11:2] && $urandom_range(3) != 0) txn.data[0] = 1'b1;
    return txn;
  endfunction

  task automatic start_txn(apb_txn_t txn);
    apb_current = txn;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_paddr = txn.addr;
    apb_pwrite = txn.write;
    apb_pwdata = txn.data;
    apb_pstrb = txn.strb;
    apb_pprot = txn.prot;
    phase = PHASE_SETUP;
    if (release_now) cover_setup_at_release++;
  endtask

  task automatic drive_cycle();
    apb_txn_t txn;

    // Reset
    last_rst_n = rst_n;
    if (reset_request != 0) begin
      rst_n = 1'b0;
      reset_request--;
    end else if (random_apb && reset_rate != 0 && $urandom_range(9999) < reset_rate) begin
      rst_n = 1'b0;
      reset_request = $urandom_range(3);
    end else begin
      rst_n = 1'b1;
    end
    release_now = !last_rst_n && rst_n;
    if (!rst_n) model_reset();

    // Count preloads, applied to the block and the model alike
    if (preload_request) begin
      dut.single_count_q = preload_single;
      model_single = preload_single;
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        dut.counter_q[c] = preload_counter;
        model_counter[c] = preload_counter;
      end
      preload_request = 0;
    end

    // APB
    if (apb_completing) begin
      apb_completed++;
      apb_completing = 0;
      phase = PHASE_IDLE;
    end
    case (phase)
      PHASE_IDLE: begin
        if (apb_queue.size() != 0 && (!apb_queue[0].wait_release || release_now)) begin
          start_txn(apb_queue.pop_front());
        end else if (apb_queue.size() == 0 && random_apb && $urandom_range(99) < apb_rate) begin
          txn = random_txn();
          txn.tag = apb_issued++;
          start_txn(txn);
        end else begin
          apb_psel = 1'b0;
          apb_penable = 1'b0;
          apb_paddr = 12'($urandom);
          apb_pwrite = $urandom_range(1);
          apb_pwdata = $urandom;
          apb_pstrb = 4'($urandom);
          apb_pprot = 3'($urandom);
        end
      end
      PHASE_SETUP: begin
        apb_penable = 1'b1;
        phase = PHASE_ACCESS;
      end
      default: ;
    endcase

    // Error events, counter events and retire pulses
    if (directed_pending) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        err_valid[s] = directed_valid[s];
        err[s] = directed_err[s];
      end
      directed_pending = 0;
    end else begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        err_valid[s] = $urandom_range(99) < err_rate;
        err[s] = random_event();
        if (tag_events) err[s].line = {32'(cycle), 6'b0, 4'(s)};
      end
    end
    if (rst_n) begin
      for (int s = 0; s < NUM_SOURCES; s++) offered_total += int'(err_valid[s]);
    end
    perf_event = '0;
    for (int c = 0; c < $bits(perf_event_t); c++) begin
      perf_event[c] = $urandom_range(99) < event_rate;
    end
    if (directed_event_pending) begin
      perf_event = directed_event;
      directed_event_pending = 0;
    end
    retire = $urandom_range(99) < retire_rate;
    if (random_apb && $urandom_range(999) == 0) init_done_value = !init_done_value;
    init_done = init_done_value;

    // Injection handshake, as the snoop filter answers it
    inj_ready = 1'b0;
    if (inj_valid && inj_respond) begin
      if (inj_wait == 0) begin
        inj_ready = 1'b1;
        inj_wait  = $urandom_range(20);
      end else begin
        inj_wait--;
      end
    end
  endtask

  // One cycle: check what the last edge left, drive this cycle, step the model
  always @(negedge clk) begin
    check_state_outputs();
    drive_cycle();
    #1;
    check_apb_outputs();
    model_step();
    cycle++;
  end

  // Directed helpers

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic apb_access(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                            bit wait_release, output read_t result);
    apb_txn_t txn;
    int unsigned tag;
    tag = apb_issued++;
    txn = '{
        write: write,
        addr: addr,
        data: data,
        strb: strb,
        prot: 3'($urandom),
        wait_release: wait_release,
        tag: tag
    };
    apb_queue.push_back(txn);
    wait (apb_completed > tag);
    result = apb_result[tag];
    apb_result.delete(tag);
  endtask

  task automatic read_expect(logic [11:0] addr, logic [31:0] expected, string what);
    read_t result;
    apb_access(0, addr, '0, 4'h0, 0, result);
    if (result.error || result.data !== expected) begin
      fail($sformatf(
           "%s: read %h gave %h (error %b), expected %h",
           what,
           addr,
           result.data,
           result.error,
           expected
           ));
    end
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] data);
    read_t result;
    apb_access(0, addr, '0, 4'h0, 0, result);
    data = result.data;
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    read_t result;
    apb_access(1, addr, data, strb, 0, result);
    if (result.error) fail($sformatf("write of %h refused", addr));
  endtask

  task automatic access_expect_error(bit write, logic [11:0] addr);
    read_t result;
    apb_access(write, addr, $urandom, 4'hF, 0, result);
    if (!result.error) fail($sformatf("%s of %h not refused", write ? "write" : "read", addr));
    if (!write && result.data !== '0) fail($sformatf("refused read of %h returned data", addr));
  endtask

  task automatic fire(bit [NUM_SOURCES-1:0] valid, err_event_t [NUM_SOURCES-1:0] events);
    @(posedge clk);
    directed_valid = valid;
    directed_err = events;
    directed_pending = 1;
    wait (!directed_pending);
  endtask

  task automatic fire_event(perf_event_t value);
    @(posedge clk);
    directed_event = value;
    directed_event_pending = 1;
    wait (!directed_event_pending);
  endtask

  task automatic reset_block(int unsigned count);
    @(posedge clk);
    reset_request = count;
    wait (reset_request == 0);
    wait_cycles(2);
  endtask

  task automatic pop_all_expect(int unsigned count);
    logic [31:0] data;
    for (int i = 0; i < count; i++) begin
      read_reg(REG_ERR_REC0, data);
      if (!data[31]) fail("ERR_REC0.VALID low with records left");
      read_reg(REG_ERR_REC1, data);
      read_reg(REG_ERR_REC2, data);
      write_reg(REG_ERR_LOG_CTRL, 32'h1);
    end
    read_expect(REG_ERR_LOG_STATUS, {16'(model_overflow), 16'h0}, "log empty after pops");
  endtask

  // Directed tests

  task automatic test_reset_values();
    read_t result;

    // An access that starts in reset waits and completes in the first cycle after it
    @(posedge clk);
    reset_request = 6;
    wait_cycles(2);
    apb_access(0, REG_ID, '0, 4'h0, 0, result);
    if (result.error || result.data !== ID_VALUE) fail("read of ID across reset");
    if (cover_access_at_release == 0) fail("access across reset did not complete at release");

    // An access whose setup phase is the first cycle after reset
    @(posedge clk);
    reset_request = 3;
    apb_access(1, REG_INT_ENABLE, 32'h0000_000F, 4'hF, 1, result);
    if (result.error) fail("write in the first cycle after reset refused");
    read_expect(REG_INT_ENABLE, 32'h0000_000F, "write in the first cycle after reset");
    reset_block(3);

    read_expect(REG_ID, ID_VALUE, "ID");
    read_expect(REG_CONFIG0, CONFIG0_VALUE, "CONFIG0");
    read_expect(REG_CONFIG1, CONFIG1_VALUE, "CONFIG1");
    read_expect(REG_CTRL, CTRL_RESET, "CTRL");
    read_expect(REG_STATUS, 32'h0, "STATUS");
    read_expect(REG_INT_ENABLE, INT_ENABLE_RESET, "INT_ENABLE");
    read_expect(REG_INT_STATUS, 32'h0, "INT_STATUS");
    read_expect(REG_ERR_LOG_STATUS, 32'h0, "ERR_LOG_STATUS");
    read_expect(REG_ERR_REC0, 32'h0, "ERR_REC0");
    read_expect(REG_ERR_REC1, 32'h0, "ERR_REC1");
    read_expect(REG_ERR_REC2, 32'h0, "ERR_REC2");
    read_expect(REG_SF_SINGLE_COUNT, 32'h0, "SF_SINGLE_COUNT");
    read_expect(REG_INJECT_CTRL, 32'h0, "INJECT_CTRL");
    read_expect(REG_INJECT_TAG_MASK0, 32'h0, "INJECT_TAG_MASK0");
    read_expect(REG_INJECT_TAG_MASK1, 32'h0, "INJECT_TAG_MASK1");
    read_expect(REG_INJECT_DIR_MASK0, 32'h0, "INJECT_DIR_MASK0");
    read_expect(REG_INJECT_DIR_MASK1, 32'h0, "INJECT_DIR_MASK1");
    for (logic [11:0] offset = REG_CNT_FIRST; offset <= REG_CNT_LAST; offset += 4) begin
      read_expect(offset, 32'h0, "event counter");
    end
    if (spec_enable !== 1'b1) fail("spec_enable_o low after reset");
    if (stash_enable !== 1'b1) fail("stash_enable_o low after reset");

    // Init done shows in STATUS
    init_done_value = 1;
    wait_cycles(2);
    read_expect(REG_STATUS, 32'h1, "STATUS.INIT_DONE");
  endtask

  task automatic test_access_errors();
    read_t result;
    logic [31:0] previous;

    foreach (UNLISTED_REGS[i]) begin
      access_expect_error(0, UNLISTED_REGS[i]);
      access_expect_error(1, UNLISTED_REGS[i]);
    end
    foreach (READ_ONLY_REGS[i]) begin
      read_reg(READ_ONLY_REGS[i], previous);
      access_expect_error(1, READ_ONLY_REGS[i]);
      if (READ_ONLY_REGS[i] != REG_STATUS) begin
        read_expect(READ_ONLY_REGS[i], previous, "read-only register after a refused write");
      end
    end
    access_expect_error(0, REG_ERR_LOG_CTRL);
    write_reg(REG_ERR_LOG_CTRL, 32'h0);

    // Low address bits and protection are ignored
    for (int low = 1; low < 4; low++) begin
      read_expect(REG_ID | 12'(low), ID_VALUE, "ID with low address bits set");
    end
    for (int prot = 0; prot < 8; prot++) begin
      apb_queue.push_back('{write: 0, addr: REG_CONFIG0, data: '0, strb: '0, prot: 3'(prot),
                          wait_release: 0, tag: apb_issued});
      apb_issued++;
      wait (apb_completed == apb_issued);
      result = apb_result[apb_issued-1];
      if (result.error || result.data !== CONFIG0_VALUE) fail("access refused for its protection");
    end
    write_reg(REG_INT_ENABLE | 12'h3, 32'h0000_0006);
    read_expect(REG_INT_ENABLE, 32'h0000_0006, "write with low address bits set");
  endtask

  task automatic test_strobes();
    write_reg(REG_INT_ENABLE, 32'h0);
    write_reg(REG_INT_ENABLE, 32'hFFFF_FFFF, 4'b0001);
    read_expect(REG_INT_ENABLE, 32'h0000_007F, "INT_ENABLE byte 0");
    write_reg(REG_INT_ENABLE, 32'hFFFF_FFFF, 4'b0010);
    read_expect(REG_INT_ENABLE, 32'h0000_017F, "INT_ENABLE byte 1");
    write_reg(REG_INT_ENABLE, 32'h0, 4'b1100);
    read_expect(REG_INT_ENABLE, 32'h0000_017F, "INT_ENABLE bytes 2 and 3");
    write_reg(REG_INT_ENABLE, 32'h0, 4'b0001);
    read_expect(REG_INT_ENABLE, 32'h0000_0100, "INT_ENABLE byte 0 cleared");

    write_reg(REG_INJECT_TAG_MASK0, 32'hA5A5_A5A5, 4'b1010);
    read_expect(REG_INJECT_TAG_MASK0, 32'hA500_A500, "INJECT_TAG_MASK0 bytes 1 and 3");
    write_reg(REG_INJECT_DIR_MASK0, 32'h1234_5678, 4'b0101);
    read_expect(REG_INJECT_DIR_MASK0, 32'h0034_0078, "INJECT_DIR_MASK0 bytes 0 and 2");
    write_reg(REG_INJECT_TAG_MASK1, 32'hFFFF_FFFF, 4'b1110);
    read_expect(REG_INJECT_TAG_MASK1, 32'h0, "INJECT_TAG_MASK1 without byte 0");
    write_reg(REG_INJECT_TAG_MASK1, 32'hFFFF_FFFF);
    read_expect(REG_INJECT_TAG_MASK1, 32'h0000_007F, "INJECT_TAG_MASK1");
    write_reg(REG_INJECT_DIR_MASK1, 32'hFFFF_FF55);
    read_expect(REG_INJECT_DIR_MASK1, 32'h0000_0055, "INJECT_DIR_MASK1");
    write_reg(REG_INJECT_CTRL, 32'hFFFF_FFF0, 4'b0100);
    read_expect(REG_INJECT_CTRL, {12'b0, 4'(WAY_W == 4 ? 4'hF : 4'h7), 16'h0},
                "INJECT_CTRL.WAY alone");
    write_reg(REG_INJECT_CTRL, 32'hFFFF_ABC0, 4'b0011);
    read_expect(REG_INJECT_CTRL, {12'b0, 4'(WAY_W == 4 ? 4'hF : 4'h7), 16'hABC0},
                "INJECT_CTRL.SET");
    write_reg(REG_INJECT_CTRL, 32'h0);

    // Strobe 0 leaves CTRL alone, and COUNTER_CLEAR reads zero
    event_rate = 50;
    wait_cycles(20);
    event_rate = 0;
    wait_cycles(3);
    write_reg(REG_CTRL, 32'h0000_0002, 4'b0000);
    write_reg(REG_CTRL, 32'h0000_0000, 4'b1110);
    read_expect(REG_CTRL, CTRL_RESET, "CTRL after writes without byte 0");
    if (model_counter[0] == 0 && model_counter[1] == 0) fail("no counter events before the clear");
    write_reg(REG_CTRL, 32'h0000_0002);
    read_expect(REG_CTRL, 32'h0, "CTRL with SPEC_READ_EN low");
    for (logic [11:0] offset = REG_CNT_FIRST; offset <= REG_CNT_LAST; offset += 4) begin
      read_expect(offset, 32'h0, "event counter after COUNTER_CLEAR");
    end
    if (spec_enable !== 1'b0) fail("spec_enable_o does not follow SPEC_READ_EN");
    write_reg(REG_CTRL, 32'h0000_0003);
    read_expect(REG_CTRL, 32'h1, "CTRL with SPEC_READ_EN high");
    if (spec_enable !== 1'b1) fail("spec_enable_o does not follow SPEC_READ_EN");
  endtask

  // STASH_EN and the three stash counters
  task automatic test_stash();
    perf_event_t value;
    int accepted, declined, dropped;

    // The enable is bit 2 and leaves the other CTRL bits alone
    write_reg(REG_CTRL, 32'h0000_0001);
    read_expect(REG_CTRL, 32'h1, "CTRL with STASH_EN low");
    if (stash_enable !== 1'b0) fail("stash_enable_o does not follow STASH_EN");
    if (spec_enable !== 1'b1) fail("spec_enable_o moved with STASH_EN");
    write_reg(REG_CTRL, 32'h0000_0004);
    read_expect(REG_CTRL, 32'h4, "CTRL with STASH_EN high and SPEC_READ_EN low");
    if (stash_enable !== 1'b1) fail("stash_enable_o does not follow STASH_EN");
    write_reg(REG_CTRL, 32'h0000_0000, 4'b1110);
    read_expect(REG_CTRL, 32'h4, "STASH_EN after a write without byte 0");
    write_reg(REG_CTRL, 32'h0000_0007);
    read_expect(REG_CTRL, 32'h5, "CTRL after COUNTER_CLEAR with both enables");

    // Each stash event counts in its own counter alone
    accepted = 0;
    declined = 0;
    dropped = 0;
    for (int n = 0; n < 9; n++) begin
      value = '0;
      value.stash_accepted = n % 2 == 0;
      value.stash_declined = n % 3 == 0;
      value.stash_dropped = n == 4 || n == 7;
      accepted += int'(value.stash_accepted);
      declined += int'(value.stash_declined);
      dropped += int'(value.stash_dropped);
      fire_event(value);
      if (n == 5) wait_cycles(3);
    end
    wait_cycles(3);
    read_expect(REG_CNT_STASH_ACCEPTED, 32'(accepted), "CNT_STASH_ACCEPTED");
    read_expect(REG_CNT_STASH_DECLINED, 32'(declined), "CNT_STASH_DECLINED");
    read_expect(REG_CNT_STASH_DROPPED, 32'(dropped), "CNT_STASH_DROPPED");
    for (logic [11:0] offset = REG_CNT_FIRST; offset < REG_CNT_STASH_ACCEPTED; offset += 4) begin
      read_expect(offset, 32'h0, "release 1.0 counter after stash events");
    end

    // COUNTER_CLEAR clears them with the others, and a reset too
    write_reg(REG_CTRL, 32'h0000_0006);
    for (logic [11:0] offset = REG_CNT_FIRST; offset <= REG_CNT_LAST; offset += 4) begin
      read_expect(offset, 32'h0, "event counter after COUNTER_CLEAR");
    end
    value = '0;
    value.stash_accepted = 1'b1;
    value.stash_declined = 1'b1;
    value.stash_dropped = 1'b1;
    fire_event(value);
    fire_event(value);
    wait_cycles(3);
    read_expect(REG_CNT_STASH_DROPPED, 32'h2, "CNT_STASH_DROPPED before the reset");
    write_reg(REG_CTRL, 32'h0000_0000);
    reset_block(3);
    read_expect(REG_CTRL, CTRL_RESET, "CTRL after a reset with both enables low");
    if (stash_enable !== 1'b1) fail("stash_enable_o low after reset");
    read_expect(REG_CNT_STASH_ACCEPTED, 32'h0, "CNT_STASH_ACCEPTED after reset");
    read_expect(REG_CNT_STASH_DECLINED, 32'h0, "CNT_STASH_DECLINED after reset");
    read_expect(REG_CNT_STASH_DROPPED, 32'h0, "CNT_STASH_DROPPED after reset");
  endtask

  // Reads the head record, checks it against an event and pops it
  task automatic pop_expect(err_event_t expected, string what);
    record_t record;
    record = to_record(expected);
    read_expect(REG_ERR_REC0, {1'b1, 6'b0, record.agent, record.way, record.set, record.class_},
                {what, ", ERR_REC0"});
    read_expect(REG_ERR_REC1, record.line[31:0], {what, ", ERR_REC1"});
    read_expect(REG_ERR_REC2, {22'b0, record.line[41:32]}, {what, ", ERR_REC2"});
    write_reg(REG_ERR_LOG_CTRL, 32'h1);
  endtask

  task automatic test_log_order();
    err_event_t [NUM_SOURCES-1:0] events;
    logic [31:0] data;
    logic [31:0] classes_seen;
    int unsigned singles;
    int unsigned lost;

    // Every source in one cycle, logged in source order, and the sources past
    // the log's depth counted in OVERFLOW
    write_reg(REG_INT_STATUS, 32'hFFFF_FFFF);
    classes_seen = '0;
    singles = 0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      events[s] = random_event();
      events[s].class_ = err_class_e'((s * 3 + 1) % NUM_CLASSES);
      classes_seen[events[s].class_] = 1'b1;
      singles += int'(events[s].class_ == ERR_SF_SINGLE);
    end
    lost = NUM_SOURCES - FIRST_CYCLE_KEPT;
    if (lost != 0) classes_seen[LOG_OVERFLOW_BIT] = 1'b1;
    fire('1, events);
    wait_cycles(2);
    read_expect(REG_ERR_LOG_STATUS, {16'(lost), 16'(FIRST_CYCLE_KEPT)},
                "every source in one cycle");
    read_expect(REG_INT_STATUS, classes_seen, "INT_STATUS after every source");
    read_expect(REG_SF_SINGLE_COUNT, singles, "SF_SINGLE_COUNT after every source");
    for (int s = 0; s < FIRST_CYCLE_KEPT; s++) begin
      pop_expect(events[s], $sformatf("record of source %0d", s));
    end
    read_expect(REG_ERR_REC0, 32'h0, "ERR_REC0 with the log empty");
    write_reg(REG_ERR_LOG_CTRL, 32'h1);
    read_expect(REG_ERR_LOG_STATUS, {16'(lost), 16'h0}, "pop of an empty log");
    write_reg(REG_ERR_LOG_CTRL, 32'h2);

    // Three cycles of every source: eight kept, the rest lost
    write_reg(REG_INT_STATUS, 32'hFFFF_FFFF);
    for (int round = 0; round < 3; round++) begin
      for (int s = 0; s < NUM_SOURCES; s++) events[s] = random_event();
      fire('1, events);
    end
    wait_cycles(2);
    read_expect(REG_ERR_LOG_STATUS, {16'(3 * NUM_SOURCES - LOG_DEPTH), 16'(LOG_DEPTH)},
                "log full after three cycles of every source");
    read_reg(REG_INT_STATUS, data);
    if (!data[LOG_OVERFLOW_BIT]) fail("LOG_OVERFLOW not set");
    pop_all_expect(8);
    write_reg(REG_ERR_LOG_CTRL, 32'h2);
    read_expect(REG_ERR_LOG_STATUS, 32'h0, "OVERFLOW after CLEAR_OVERFLOW");
    write_reg(REG_INT_STATUS, 32'h0000_0100);
    read_reg(REG_INT_STATUS, data);
    if (data[LOG_OVERFLOW_BIT]) fail("LOG_OVERFLOW not cleared by its W1C write");
    write_reg(REG_INT_STATUS, 32'hFFFF_FFFF);
  endtask

  // Fills the log with records of source 0, one cycle each
  task automatic fill_log(int unsigned count, output err_event_t filled[$]);
    err_event_t [NUM_SOURCES-1:0] events;
    filled.delete();
    for (int n = 0; n < count; n++) begin
      for (int s = 0; s < NUM_SOURCES; s++) events[s] = random_event();
      filled.push_back(events[0]);
      fire(NUM_SOURCES'(1), events);
    end
    wait_cycles(2);
  endtask

  // Events that reach the log in the cycle in which a write of ERR_LOG_CTRL
  // takes effect: they are driven in the write's setup phase
  task automatic fire_with_log_ctrl(bit [NUM_SOURCES-1:0] valid,
                                    err_event_t [NUM_SOURCES-1:0] events, logic [31:0] data);
    int unsigned tag;
    wait (phase == PHASE_IDLE && apb_queue.size() == 0);
    @(posedge clk);
    tag = apb_issued++;
    apb_queue.push_back('{write: 1, addr: REG_ERR_LOG_CTRL, data: data, strb: 4'hF, prot: 3'b000,
                          wait_release: 0, tag: tag});
    directed_valid = valid;
    directed_err = events;
    directed_pending = 1;
    wait (apb_completed > tag);
    apb_result.delete(tag);
  endtask

  // Records of one cycle against a nearly full log, and pops and
  // CLEAR_OVERFLOW in the cycle of the records. The expected values come
  // from the rules of the register map, not from the model.
  task automatic test_log_nearly_full();
    err_event_t [NUM_SOURCES-1:0] events;
    err_event_t filled[$];
    bit [NUM_SOURCES-1:0] valid;
    int unsigned picked[$];

    write_reg(REG_ERR_LOG_CTRL, 32'h2);

    // Six records held, then source 1 and the three last sources: the first
    // two in source order are kept and the other two lost
    fill_log(6, filled);
    for (int s = 0; s < NUM_SOURCES; s++) events[s] = random_event();
    valid = '0;
    valid[1] = 1'b1;
    for (int s = NUM_SOURCES - 3; s < NUM_SOURCES; s++) valid[s] = 1'b1;
    picked.delete();
    for (int s = 0; s < NUM_SOURCES; s++) if (valid[s]) picked.push_back(s);
    fire(valid, events);
    wait_cycles(2);
    read_expect(REG_ERR_LOG_STATUS, 32'h0002_0008, "two of four kept in a log of six");
    foreach (filled[n]) pop_expect(filled[n], "record held before the cycle");
    pop_expect(events[picked[0]], "first source of the cycle");
    pop_expect(events[picked[1]], "second source of the cycle");
    read_expect(REG_ERR_LOG_STATUS, 32'h0002_0000, "log empty after the pops");

    // Full log: a pop and CLEAR_OVERFLOW in the cycle of every source. The
    // freed entry is not used in that cycle, so every record is lost and
    // OVERFLOW restarts from them.
    fill_log(8, filled);
    for (int s = 0; s < NUM_SOURCES; s++) events[s] = random_event();
    fire_with_log_ctrl('1, events, 32'h3);
    wait_cycles(2);
    read_expect(REG_ERR_LOG_STATUS, {16'(NUM_SOURCES), 16'h7},
                "pop and clear in the cycle of every source");

    // One entry free and a pop: source 0 is kept and the rest counted
    fire_with_log_ctrl('1, events, 32'h1);
    wait_cycles(2);
    read_expect(REG_ERR_LOG_STATUS, {16'(2 * NUM_SOURCES - 1), 16'h7},
                "pop in the cycle of every source with one entry free");

    // CLEAR_OVERFLOW alone in the cycle of every source, one entry free
    fire_with_log_ctrl('1, events, 32'h2);
    wait_cycles(2);
    read_expect(REG_ERR_LOG_STATUS, {16'(NUM_SOURCES - 1), 16'h8},
                "clear in the cycle of every source with one entry free");
    for (int n = 2; n < 8; n++) pop_expect(filled[n], "record held before the pops");
    pop_expect(events[0], "source 0 after the pop");
    pop_expect(events[0], "source 0 after the clear");
    write_reg(REG_ERR_LOG_CTRL, 32'h2);
    read_expect(REG_ERR_LOG_STATUS, 32'h0, "log empty and OVERFLOW cleared");
    write_reg(REG_INT_STATUS, 32'hFFFF_FFFF);
  endtask

  // Sustained events with software popping: every event offered is either
  // popped, still held or counted in OVERFLOW, and the records leave in the
  // order of their cycles and, within a cycle, of their sources. Each record
  // carries its cycle and source in its line field. The counts come from the
  // stimulus and the pops, not from the model.
  task automatic test_log_accounting();
    logic [31:0] data;
    logic [41:0] line;
    logic [41:0] last_line;
    bit first;
    int unsigned popped;
    int unsigned held;
    int unsigned overflow;
    int unsigned rates[6] = '{20, 0, 1, 60, 0, 3};

    write_reg(REG_ERR_LOG_CTRL, 32'h2);
    read_expect(REG_ERR_LOG_STATUS, 32'h0, "log empty before the accounting");
    offered_total = 0;
    popped = 0;
    first = 1;
    tag_events = 1;
    for (int segment = 0; segment < 48; segment++) begin
      err_rate = rates[segment%6];
      for (int n = 0; n < 12; n++) begin
        read_reg(REG_ERR_REC0, data);
        if (!data[31]) continue;
        read_reg(REG_ERR_REC1, data);
        line[31:0] = data;
        read_reg(REG_ERR_REC2, data);
        line[41:32] = data[9:0];
        write_reg(REG_ERR_LOG_CTRL, 32'h1);
        popped++;
        if (!first && line <= last_line) begin
          fail($sformatf("record %h left the log after %h", line, last_line));
        end
        last_line = line;
        first = 0;
      end
    end
    err_rate = 0;
    tag_events = 0;
    wait_cycles(4);
    read_reg(REG_ERR_LOG_STATUS, data);
    held = data[3:0];
    overflow = data[31:16];
    $display("%0d sources: %0d offered, %0d popped, %0d held, %0d lost", NUM_SOURCES,
             offered_total, popped, held, overflow);
    if (overflow == 0 || overflow == 32'hFFFF) fail("accounting did not overflow unsaturated");
    if (popped + held + overflow != offered_total) begin
      fail($sformatf("%0d offered, but %0d popped, %0d held and %0d lost", offered_total, popped,
                     held, overflow));
    end
    pop_all_expect(held);
    write_reg(REG_ERR_LOG_CTRL, 32'h2);
    write_reg(REG_INT_STATUS, 32'hFFFF_FFFF);
  endtask

  task automatic test_interrupt();
    err_event_t [NUM_SOURCES-1:0] events;

    for (int s = 0; s < NUM_SOURCES; s++) events[s] = random_event();
    write_reg(REG_INT_ENABLE, 32'h0);
    events[2].class_ = ERR_PROTOCOL;
    fire(NUM_SOURCES'(4), events);
    wait_cycles(3);
    if (irq !== 1'b0) fail("irq_o high with every cause disabled");
    read_expect(REG_INT_STATUS, 32'h0000_0008, "INT_STATUS class 3");
    write_reg(REG_INT_ENABLE, 32'h0000_0008);
    if (irq !== 1'b1) fail("irq_o low with class 3 enabled");
    write_reg(REG_INT_STATUS, 32'h0000_0001);
    if (irq !== 1'b1) fail("irq_o dropped by a W1C write of another bit");
    write_reg(REG_INT_STATUS, 32'h0000_0008, 4'b0010);
    if (irq !== 1'b1) fail("irq_o dropped by a W1C write without its byte");
    write_reg(REG_INT_STATUS, 32'h0000_0008);
    if (irq !== 1'b0) fail("irq_o high after its cause was cleared");

    // Single-bit errors are not enabled by default
    write_reg(REG_INT_ENABLE, INT_ENABLE_RESET);
    events[0].class_ = ERR_SF_SINGLE;
    fire(NUM_SOURCES'(1), events);
    wait_cycles(3);
    if (irq !== 1'b0) fail("irq_o raised by a single-bit error with the reset enables");
    write_reg(REG_INT_STATUS, 32'hFFFF_FFFF);
    pop_all_expect(2);
  endtask

  task automatic test_injection();
    logic [31:0] data;

    inj_respond = 0;
    write_reg(REG_INJECT_TAG_MASK0, 32'hFFFF_FFFF);
    write_reg(REG_INJECT_TAG_MASK1, 32'h0000_007F);
    write_reg(REG_INJECT_DIR_MASK0, 32'h0000_0003);
    write_reg(REG_INJECT_DIR_MASK1, 32'h0000_0040);
    write_reg(REG_INJECT_CTRL, {12'b0, 4'h5, 12'h9A3, 3'b0, 1'b1});
    wait_cycles(2);
    if (inj_valid !== 1'b1) fail("inj_valid_o low after ARM");

    // Writes while armed are ignored
    write_reg(REG_INJECT_CTRL, 32'h0);
    write_reg(REG_INJECT_TAG_MASK0, 32'h0);
    write_reg(REG_INJECT_DIR_MASK1, 32'h0);
    read_expect(REG_INJECT_CTRL, {12'b0, 4'h5, 12'h9A3, 3'b0, 1'b1}, "INJECT_CTRL while armed");
    read_expect(REG_INJECT_TAG_MASK0, 32'hFFFF_FFFF, "INJECT_TAG_MASK0 while armed");
    wait_cycles(30);
    if (inj_valid !== 1'b1) fail("inj_valid_o dropped before inj_ready_i");

    inj_respond = 1;
    inj_wait = 0;
    wait_cycles(3);
    read_reg(REG_INJECT_CTRL, data);
    if (data[0]) fail("ARM not cleared by inj_ready_i");
    if (inj_valid !== 1'b0) fail("inj_valid_o high after inj_ready_i");
    read_expect(REG_INJECT_TAG_MASK0, 32'hFFFF_FFFF, "INJECT_TAG_MASK0 after the injection");

    // Arm again with a new target
    write_reg(REG_INJECT_DIR_MASK0, 32'h8000_0000);
    write_reg(REG_INJECT_CTRL, {12'b0, 4'h2, 12'h001, 3'b0, 1'b1});
    wait_cycles(40);
    read_reg(REG_INJECT_CTRL, data);
    if (data[0]) fail("second ARM not cleared");
  endtask

  task automatic test_saturation();
    err_event_t [NUM_SOURCES-1:0] events;

    // RETIRED_WAYS stops at 0xFFFF
    retire_rate = 100;
    wait_cycles(65_600);
    retire_rate = 0;
    wait_cycles(3);
    read_expect(REG_STATUS, 32'hFFFF_0001, "RETIRED_WAYS saturated");

    // OVERFLOW stops at 0xFFFF
    err_rate = 100;
    wait_cycles(11_000);
    err_rate = 0;
    wait_cycles(3);
    read_expect(REG_ERR_LOG_STATUS, 32'hFFFF_0008, "OVERFLOW saturated");
    write_reg(REG_ERR_LOG_CTRL, 32'h3);
    read_expect(REG_ERR_LOG_STATUS, 32'h0000_0007, "pop and clear in one write");
    pop_all_expect(7);

    // The corrected-error count saturates and the event counters wrap
    @(posedge clk);
    preload_single  = 32'hFFFF_FFFD;
    preload_counter = 32'hFFFF_FFFE;
    preload_request = 1;
    wait (!preload_request);
    for (int s = 0; s < NUM_SOURCES; s++) begin
      events[s] = random_event();
      events[s].class_ = ERR_SF_SINGLE;
    end
    fire('1, events);
    wait_cycles(2);
    read_expect(REG_SF_SINGLE_COUNT, 32'hFFFF_FFFF, "SF_SINGLE_COUNT saturated");
    event_rate = 100;
    wait_cycles(4);
    event_rate = 0;
    wait_cycles(3);
    pop_all_expect(FIRST_CYCLE_KEPT);
    write_reg(REG_INT_STATUS, 32'hFFFF_FFFF);
    write_reg(REG_CTRL, 32'h0000_0003);
    read_expect(REG_SF_SINGLE_COUNT, 32'h0, "SF_SINGLE_COUNT after COUNTER_CLEAR");
  endtask

  task automatic random_phase(int unsigned cycles, int unsigned rate_err, int unsigned rate_apb);
    err_rate = rate_err;
    event_rate = 30;
    retire_rate = 2;
    apb_rate = rate_apb;
    inj_respond = 1;
    random_apb = 1;
    reset_rate = 3;
    wait_cycles(cycles);
    random_apb = 0;
    reset_rate = 0;
    err_rate = 0;
    event_rate = 0;
    retire_rate = 0;
    wait (phase == PHASE_IDLE && reset_request == 0);
    wait_cycles(4);
  endtask

  // Watchdog
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_regs: seed %0d, build %0d, %0d error sources", seed, BUILD_ID, NUM_SOURCES);

    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    last_rst_n = 1'b0;
    reset_request = 4;
    phase = PHASE_IDLE;
    apb_completing = 0;
    apb_issued = 0;
    apb_completed = 0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_paddr = '0;
    apb_pwrite = 1'b0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    err_rate = 0;
    event_rate = 0;
    retire_rate = 0;
    random_apb = 0;
    apb_rate = 0;
    reset_rate = 0;
    inj_respond = 0;
    inj_wait = 0;
    init_done_value = 0;
    directed_pending = 0;
    tag_events = 0;
    offered_total = 0;
    preload_request = 0;
    directed_event_pending = 0;
    err_valid = '0;
    err = '0;
    perf_event = '0;
    retire = 1'b0;
    inj_ready = 1'b0;
    init_done = 1'b0;
    model_reset();

    wait_cycles(8);
    test_reset_values();
    test_access_errors();
    test_strobes();
    test_log_order();
    test_log_nearly_full();
    test_log_accounting();
    test_interrupt();
    test_injection();
    test_saturation();
    test_stash();

    // Random traffic: light errors with busy software, then bursts that overflow
    random_phase(RANDOM_CYCLES / 2, 5, 60);
    random_phase(RANDOM_CYCLES / 2, 25, 40);

    $display("multi-source %0d lost %0d pop-at-full %0d w1c-meets-raise %0d clear-meets-event %0d",
             cover_multi_source, cover_lost, cover_pop_at_full, cover_w1c_meets_raise,
             cover_clear_meets_event);
    $display("inject blocked %0d done %0d, reset in transfer %0d, access at release %0d",
             cover_inject_write_blocked, cover_inject_done, cover_reset_in_transfer,
             cover_access_at_release);
    $display("setup at release %0d, slverr %0d, partial strobes %0d, irq rises %0d",
             cover_setup_at_release, cover_slverr, cover_partial_strobe, cover_irq_rise);
    $display("saturated: overflow %0d retired %0d single %0d, counters wrapped %0d",
             cover_overflow_saturated, cover_retired_saturated, cover_single_saturated,
             cover_counter_wrapped);

    if (cover_multi_source == 0 || cover_lost == 0 || cover_pop_at_full == 0 ||
        cover_w1c_meets_raise == 0 || cover_clear_meets_event == 0 ||
        cover_inject_write_blocked == 0 || cover_inject_done == 0 ||
        cover_reset_in_transfer == 0 || cover_access_at_release == 0 ||
        cover_setup_at_release == 0 || cover_slverr == 0 || cover_partial_strobe == 0 ||
        cover_overflow_saturated == 0 || cover_retired_saturated == 0 ||
        cover_single_saturated == 0 || cover_counter_wrapped == 0 || cover_irq_rise == 0) begin
      fail("a cover point was not reached");
    end
    $display("%0d sources: %0d cycles, %0d errors", NUM_SOURCES, cycle, errors);
    errors_o = errors;
    done_o = 1;
  end

endmodule
