// Error, recovery and register tests, included in sph_tb_tests.svh

import "DPI-C" function int sph_regs_count();
import "DPI-C" function string sph_regs_name(input int index);
import "DPI-C" function int sph_regs_offset(input int index);
import "DPI-C" function int sph_regs_find(input string name);
import "DPI-C" function int sph_regs_constant(input string name, output int known);
import "DPI-C" function int sph_regs_reset(input string name, input int large_build);

localparam bit LARGE_BUILD = sph_cfg_pkg::BUILD_ID == 0;
localparam int PHANTOM = NUM_PORTS - 1;

// Block code 0x5348, release 1.0
localparam logic [31:0] ID_VALUE = 32'h5348_0100;

typedef logic [38:0] code_word_t;

typedef enum int {
  ACCESS_RO,
  ACCESS_RW,
  ACCESS_W1C,
  ACCESS_WO
} access_e;

// Register map as the specification gives it
typedef struct {
  string       name;
  int          offset;
  access_e     access;
  logic [31:0] reset;
  logic [31:0] writable;
} register_t;

typedef struct {
  int     error_class;
  int     set;
  int     way;
  int     agent;
  longint line;
} error_record_t;

// Event counters against what the testbench saw at the ports
typedef struct {
  longint requests;
  longint retries;
  longint snoops;
  longint reads;
  longint writes;
} port_counts_t;

// Records drained while traffic runs, counted by class and line
int unsigned drained_records[longint];
int unsigned drained_total;
int unsigned drained_lost;
bit          drain_on;

bit apb_background_on;
int unsigned apb_background_transfers;

// Answers, completions and memory writes at the ports for the stray data
// tests: the cycle of the latest snoop-data (beat 0) and snoop-ack by agent
// and home id, of the latest completion by line and agent, and every write
// of a line with its data
typedef struct {
  longint                               cycle;
  int                                   id;
  longint                               line;
  logic [AXI_DATA_W*BEATS_PER_LINE-1:0] data;
} line_write_t;

longint                               snoop_data_cycle[int];
longint                               snoop_ack_cycle[int];
longint                               completion_cycle[longint];
line_write_t                          line_writes[longint][$];
line_write_t                          write_addresses[$];
logic [AXI_DATA_W*BEATS_PER_LINE-1:0] write_data_queue[$];
logic [AXI_DATA_W*BEATS_PER_LINE-1:0] write_data_open;
int unsigned                          write_beats_open;

always @(posedge clk) begin
  if (!rst_n) begin
    write_addresses.delete();
    write_data_queue.delete();
    write_beats_open = 0;
  end else begin
    line_write_t write;
    if (dat_in_valid && !junk && dat_in_flit.beat == 1'b0 && dat_in_flit.op == DIN_SNOOP_DATA) begin
      snoop_data_cycle[int'(dat_in_flit.src) * 1024 + int'(dat_in_flit.hid)] = cycle;
    end
    if (rsp_in_valid && !junk && rsp_in_flit.op == RIN_SNOOP_ACK) begin
      snoop_ack_cycle[int'(rsp_in_flit.src) * 1024 + int'(rsp_in_flit.hid)] = cycle;
    end
    if (dat_out_valid && dat_out_flit.beat == 1'b0) begin
      completion_cycle[longint'(dat_out_flit.line) * 64 + longint'(dat_out_flit.dst)] = cycle;
    end

    // AW and W pair up in order, whichever comes first
    if (awvalid && awready) begin
      write_addresses.push_back('{cycle: cycle, id: int'(awid), line: longint'(awaddr >> LINE_OFFSET_W), data: '0});
    end
    if (wvalid && wready) begin
      if (write_beats_open < BEATS_PER_LINE) write_data_open[write_beats_open*AXI_DATA_W+:AXI_DATA_W] = wdata;
      write_beats_open++;
      if (wlast) begin
        write_data_queue.push_back(write_data_open);
        write_beats_open = 0;
      end
    end
    while (write_addresses.size() != 0 && write_data_queue.size() != 0) begin
      write = write_addresses.pop_front();
      write.data = write_data_queue.pop_front();
      line_writes[write.line].push_back(write);
    end
  end
end

class ErrorTests extends TopTests;

  // Header access

  static function int register_offset(string name);
    int offset = sph_regs_find(name);
    if (offset < 0) $fatal(1, "%s: register %s is not in the header", test_name, name);
    return offset;
  endfunction

  static function logic [31:0] header_value(string name);
    int known;
    int value = sph_regs_constant(name, known);
    if (known == 0) $fatal(1, "%s: %s is not in the header", test_name, name);
    return 32'(value);
  endfunction

  static function int field_of(logic [31:0] value, string mask, string shift);
    return int'((value & header_value(mask)) >> header_value(shift));
  endfunction

  static function logic [31:0] config0_of_build();
    return 32'(sph_cfg_pkg::NUM_AGENTS) | (32'(sph_cfg_pkg::NUM_TRACKERS) << 8) | (32'(sph_cfg_pkg::SF_WAYS) << 16) |
        (32'(sph_cfg_pkg::SF_BANKS) << 24) | (32'(sph_cfg_pkg::BUILD_ID) << 28);
  endfunction

  static function logic [31:0] config1_of_build();
    return 32'(SF_SETS) | (32'(sph_cfg_pkg::SLICE_BITS) << 16) | (32'(sph_cfg_pkg::SF_POINTER_MODE) << 20) |
        (32'(NUM_BI_SLOTS) << 21) | (32'(sph_cfg_pkg::WB_ENTRIES) << 24);
  endfunction

  // The small build has three way bits, so the top bit of the WAY field is not checked there
  static function logic [31:0] inject_ctrl_writable();
    return LARGE_BUILD ? 32'h000F_FFF1 : 32'h0007_FFF1;
  endfunction

  static function void register_map(output register_t map[$]);
    map.delete();
    map.push_back('{"ID", 'h000, ACCESS_RO, ID_VALUE, '0});
    map.push_back('{"CONFIG0", 'h004, ACCESS_RO, config0_of_build(), '0});
    map.push_back('{"CONFIG1", 'h008, ACCESS_RO, config1_of_build(), '0});
    map.push_back('{"CTRL", 'h010, ACCESS_RW, 32'h0000_0005, 32'h0000_0005});
    map.push_back('{"STATUS", 'h014, ACCESS_RO, '0, '0});
    map.push_back('{"INT_ENABLE", 'h018, ACCESS_RW, 32'h0000_017E, 32'h0000_017F});
    map.push_back('{"INT_STATUS", 'h01C, ACCESS_W1C, '0, '0});
    map.push_back('{"ERR_LOG_STATUS", 'h020, ACCESS_RO, '0, '0});
    map.push_back('{"ERR_LOG_CTRL", 'h024, ACCESS_WO, '0, '0});
    map.push_back('{"ERR_REC0", 'h028, ACCESS_RO, '0, '0});
    map.push_back('{"ERR_REC1", 'h02C, ACCESS_RO, '0, '0});
    map.push_back('{"ERR_REC2", 'h030, ACCESS_RO, '0, '0});
    map.push_back('{"SF_SINGLE_COUNT", 'h040, ACCESS_RO, '0, '0});
    map.push_back('{"INJECT_CTRL", 'h050, ACCESS_RW, '0, inject_ctrl_writable()});
    map.push_back('{"INJECT_TAG_MASK0", 'h054, ACCESS_RW, '0, 32'hFFFF_FFFF});
    map.push_back('{"INJECT_TAG_MASK1", 'h058, ACCESS_RW, '0, 32'h0000_007F});
    map.push_back('{"INJECT_DIR_MASK0", 'h05C, ACCESS_RW, '0, 32'hFFFF_FFFF});
    map.push_back('{"INJECT_DIR_MASK1", 'h060, ACCESS_RW, '0, 32'h0000_007F});
    map.push_back('{"CNT_REQUESTS", 'h080, ACCESS_RO, '0, '0});
    map.push_back('{"CNT_RETRIES", 'h084, ACCESS_RO, '0, '0});
    map.push_back('{"CNT_SNOOPS", 'h088, ACCESS_RO, '0, '0});
    map.push_back('{"CNT_MEM_READS", 'h08C, ACCESS_RO, '0, '0});
    map.push_back('{"CNT_SPEC_DROPPED", 'h090, ACCESS_RO, '0, '0});
    map.push_back('{"CNT_MEM_WRITES", 'h094, ACCESS_RO, '0, '0});
    map.push_back('{"CNT_EVICTIONS", 'h098, ACCESS_RO, '0, '0});
    map.push_back('{"CNT_BACK_INVAL", 'h09C, ACCESS_RO, '0, '0});
    map.push_back('{"CNT_STASH_ACCEPTED", 'h0A0, ACCESS_RO, '0, '0});
    map.push_back('{"CNT_STASH_DECLINED", 'h0A4, ACCESS_RO, '0, '0});
    map.push_back('{"CNT_STASH_DROPPED", 'h0A8, ACCESS_RO, '0, '0});
  endfunction

  // Register access

  static task register_read(string name, output logic [31:0] value);
    bit error;
    u_apb.read(APB_ADDR_W'(register_offset(name)), value, error);
    check(!error, $sformatf("read of %s raised PSLVERR", name));
  endtask

  static task register_write(string name, logic [31:0] value, logic [3:0] strobe = 4'b1111);
    bit error;
    u_apb.write(APB_ADDR_W'(register_offset(name)), value, error, strobe);
    check(!error, $sformatf("write of %s raised PSLVERR", name));
  endtask

  static task expect_register(string name, logic [31:0] expected, logic [31:0] mask = '1);
    logic [31:0] value;
    register_read(name, value);
    check((value & mask) == (expected & mask),
          $sformatf("%s reads 0x%08h, expected 0x%08h under mask 0x%08h", name, value, expected, mask));
  endtask

  // Error log

  static task log_status(output int level, output int overflow);
    logic [31:0] value;
    register_read("ERR_LOG_STATUS", value);
    level = field_of(value, "ERR_LOG_STATUS_LEVEL_MASK", "ERR_LOG_STATUS_LEVEL_SHIFT");
    overflow = field_of(value, "ERR_LOG_STATUS_OVERFLOW_MASK", "ERR_LOG_STATUS_OVERFLOW_SHIFT");
  endtask

  static task log_head(output bit valid, output error_record_t record);
    logic [31:0] first;
    logic [31:0] low;
    logic [31:0] high;
    register_read("ERR_REC0", first);
    register_read("ERR_REC1", low);
    register_read("ERR_REC2", high);
    valid = (first & header_value("ERR_REC0_VALID")) != 0;
    record.error_class = field_of(first, "ERR_REC0_CLASS_MASK", "ERR_REC0_CLASS_SHIFT");
    record.set = field_of(first, "ERR_REC0_SET_MASK", "ERR_REC0_SET_SHIFT");
    record.way = field_of(first, "ERR_REC0_WAY_MASK", "ERR_REC0_WAY_SHIFT");
    record.agent = field_of(first, "ERR_REC0_AGENT_MASK", "ERR_REC0_AGENT_SHIFT");
    record.line = (longint'(high & header_value("ERR_REC2_LINE_HI_MASK")) << 32) | longint'(low);
  endtask

  static task log_pop();
    register_write("ERR_LOG_CTRL", header_value("ERR_LOG_CTRL_POP"));
  endtask

  static task wait_log_level(int level, string what, int timeout = 4000);
    int seen;
    int overflow;
    int waited = 0;
    forever begin
      log_status(seen, overflow);
      if (seen >= level) break;
      repeat (8) @(posedge clk);
      waited += 11;
      if (waited > timeout) begin
        $fatal(1, "%s: %s: the log holds %0d records after %0d cycles, expected %0d", test_name, what, seen,
               waited, level);
      end
    end
  endtask

  static function string record_text(error_record_t record);
    return $sformatf("class %0d set 0x%03h way %0d agent %0d line 0x%0h", record.error_class, record.set, record.way,
                     record.agent, record.line);
  endfunction

  static function int set_of_line(longint line);
    return int'(line_index(line_addr_t'(line)));
  endfunction

  // Head record must be the expected one; it is then popped
  static task expect_record(string what, int error_class, int set, int way, int agent, longint line);
    bit valid;
    error_record_t record;
    error_record_t expected;
    expected = '{error_class, set, way, agent, line};
    log_head(valid, record);
    check(valid, $sformatf("%s: no valid record at the head of the log", what));
    check(record.error_class == expected.error_class && record.set == expected.set && record.way == expected.way &&
              record.agent == expected.agent && record.line == expected.line, $sformatf("%s: record %s, expected %s", what, record_text(record), record_text(expected)));
    log_pop();
  endtask

  static task expect_log_empty(string what);
    int level;
    int overflow;
    bit valid;
    error_record_t record;
    log_status(level, overflow);
    log_head(valid, record);
    check(level == 0 && !valid, $sformatf("%s: log holds %0d records, head valid %0d (%s)", what, level, valid,
                                          record_text(record)));
  endtask

  // Interrupt, which is registered, so it is sampled a little after the access that changes it
  static task expect_irq(bit expected, string what);
    repeat (3) @(posedge clk);
    check(irq === expected, $sformatf("%s: interrupt is %b, expected %b", what, irq, expected));
  endtask

  static function logic [31:0] class_bit(int error_class);
    return 32'(1) << error_class;
  endfunction

  // Error injection

  static task arm_injection(int set, int way, code_word_t tag_flip, code_word_t dir_flip);
    register_write("INJECT_TAG_MASK0", tag_flip[31:0]);
    register_write("INJECT_TAG_MASK1", 32'(tag_flip[38:32]));
    register_write("INJECT_DIR_MASK0", dir_flip[31:0]);
    register_write("INJECT_DIR_MASK1", 32'(dir_flip[38:32]));
    register_write("INJECT_CTRL", header_value("INJECT_CTRL_ARM") | (32'(set) << header_value("INJECT_CTRL_SET_SHIFT")) |
                   (32'(way) << header_value("INJECT_CTRL_WAY_SHIFT")));
  endtask

  static task wait_injected(string what, int timeout = 4000);
    logic [31:0] value;
    int waited = 0;
    forever begin
      register_read("INJECT_CTRL", value);
      if ((value & header_value("INJECT_CTRL_ARM")) == 0) break;
      repeat (5) @(posedge clk);
      waited += 8;
      if (waited > timeout) $fatal(1, "%s: %s: ARM still set after %0d cycles", test_name, what, waited);
    end
  endtask

  static task way_of(longint line, output int way);
    u_home_check.find_way(line, way);
    check(way >= 0, $sformatf("line 0x%0h has no snoop filter entry", line));
  endtask

  static task expect_kind(int set, int way, dir_kind_e expected, string what);
    dir_kind_e kind;
    u_home_check.kind_of(set, way, kind);
    check(kind == expected, $sformatf("%s: set 0x%03h way %0d holds a %s entry, expected %s", what, set, way, kind.name(),
                                      expected.name()));
  endtask

  // Two flipped bits of a code word: a data bit and a check bit
  static function code_word_t double_flip(int data_bit);
    return (code_word_t'(1) << data_bit) | (code_word_t'(1) << 34);
  endfunction

  // Lines of the error tests sit in sets of their own, away from the random pools
  static function int error_set(int index);
    return 'h900 + 16 * index + 3;
  endfunction

  // Background traffic that keeps away from the directed lines. A capacity above
  // the pool keeps agents from evicting directed lines to make room.
  static task background_traffic(int region, int pool, bit phantom_idle, int outstanding);
    u_fabric.configure(random_fabric(8));
    u_mem.configure(random_memory());
    for (int a = 0; a < NUM_PORTS; a++) begin
      knobs[a] = random_knobs(region, pool);
      knobs[a].capacity = 64;
      knobs[a].think_max = 12;
      knobs[a].max_outstanding = outstanding;
      if (phantom_idle && a == PHANTOM) knobs[a].enable = 1'b0;
      command(a, CMD_CONFIGURE);
    end
  endtask

  // Settles the directed lines: done-acks in and the entries written
  static task settle();
    repeat (120) @(posedge clk);
  endtask

  // Registers

  static task check_probe(int probes_before, string what);
    int waited = 0;
    while (u_apb.probes == probes_before && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    check(u_apb.probes == probes_before + 1, $sformatf("%s: no APB access was offered in the first cycle", what));
    check(!u_apb.probe_aborted, $sformatf("%s: the first-cycle access did not complete", what));
    check(!u_apb.probe_error && u_apb.probe_data == ID_VALUE,
          $sformatf("%s: first-cycle read of ID gave 0x%08h, PSLVERR %0d", what, u_apb.probe_data, u_apb.probe_error));
    check(u_apb.probe_waits <= 3, $sformatf("%s: first-cycle access took %0d wait states", what, u_apb.probe_waits));
    $display("%s: %s: first-cycle read of ID took %0d wait states", test_name, what, u_apb.probe_waits);
  endtask

  static task expect_reset_values(string what, bit init_done);
    register_t map[$];
    register_map(map);
    foreach (map[i]) begin
      logic [31:0] value;
      bit error;
      logic [31:0] expected = map[i].reset;
      if (map[i].access == ACCESS_WO) continue;
      if (map[i].name == "STATUS" && init_done) expected = header_value("STATUS_INIT_DONE");
      u_apb.read(APB_ADDR_W'(register_offset(map[i].name)), value, error);
      check(!error, $sformatf("%s: read of %s raised PSLVERR", what, map[i].name));
      check(value == expected, $sformatf("%s: %s reads 0x%08h, reset value 0x%08h", what, map[i].name, value, expected));
    end
  endtask

  // Header against the specification's map and the build
  static task check_header();
    register_t map[$];
    register_map(map);
    check(sph_regs_count() == map.size(), $sformatf("header lists %0d registers, the specification %0d", sph_regs_count(),
                                                    map.size()));
    foreach (map[i]) begin
      check(register_offset(map[i].name) == map[i].offset,
            $sformatf("header puts %s at 0x%03h, the specification at 0x%03h", map[i].name, register_offset(map[i].name),
                      map[i].offset));
      check(32'(sph_regs_reset(map[i].name, int'(LARGE_BUILD))) == map[i].reset,
            $sformatf("header resets %s to 0x%08h, the specification to 0x%08h", map[i].name,
                      sph_regs_reset(map[i].name, int'(LARGE_BUILD)), map[i].reset));
    end

    // ID fields
    check(field_of(ID_VALUE, "ID_BLOCK_MASK", "ID_BLOCK_SHIFT") == 'h5348, "header's ID block field is not 0x5348");
    check(field_of(ID_VALUE, "ID_MAJOR_MASK", "ID_MAJOR_SHIFT") == 1, "header's ID major revision is not 1");
    check(field_of(ID_VALUE, "ID_MINOR_MASK", "ID_MINOR_SHIFT") == 0, "header's ID minor revision is not 0");
  endtask

  static function bit listed_offset(int offset);
    register_t map[$];
    register_map(map);
    foreach (map[i]) if (map[i].offset == offset) return 1'b1;
    return 1'b0;
  endfunction

  static task access_rules();
    register_t map[$];
    logic [31:0] value;
    bit error;
    int unlisted = 0;
    register_map(map);

    // Read-only registers refuse writes and keep their value
    foreach (map[i]) begin
      logic [31:0] prior;
      if (map[i].access != ACCESS_RO) continue;
      u_apb.read(APB_ADDR_W'(map[i].offset), prior, error);
      u_apb.write(APB_ADDR_W'(map[i].offset), ~prior, error);
      check(error, $sformatf("write to read-only %s gave no PSLVERR", map[i].name));
      u_apb.read(APB_ADDR_W'(map[i].offset), value, error);
      check(!error && value == prior, $sformatf("write to read-only %s changed it to 0x%08h", map[i].name, value));
    end

    // The write-only log control refuses reads and returns zero
    u_apb.read(APB_ADDR_W'(register_offset("ERR_LOG_CTRL")), value, error);
    check(error && value == 0, $sformatf("read of ERR_LOG_CTRL gave 0x%08h, PSLVERR %0d", value, error));
    u_apb.write(APB_ADDR_W'(register_offset("ERR_LOG_CTRL")), '0, error);
    check(!error, "write of ERR_LOG_CTRL raised PSLVERR");

    // Every unlisted word of the low page, and a spread above it, reads zero with PSLVERR
    for (int offset = 0; offset < 'h1000; offset += 4) begin
      if (listed_offset(offset) || (offset >= 'h100 && offset % 'h124 != 0 && offset != 'hFFC)) continue;
      unlisted++;
      u_apb.read(APB_ADDR_W'(offset), value, error);
      check(error && value == 0, $sformatf("read of unlisted offset 0x%03h gave 0x%08h, PSLVERR %0d", offset, value, error));
      u_apb.write(APB_ADDR_W'(offset), 32'hFFFF_FFFF, error);
      check(error, $sformatf("write of unlisted offset 0x%03h gave no PSLVERR", offset));
    end

    // Address bits 1:0 are ignored
    u_apb.read(APB_ADDR_W'(register_offset("ID") + 3), value, error);
    check(!error && value == ID_VALUE, $sformatf("read of ID at offset 3 gave 0x%08h", value));
    $display("%s: %0d unlisted offsets refused", test_name, unlisted);

    // Read-write registers keep exactly their fields
    foreach (map[i]) begin
      logic [31:0] patterns[4] = '{32'hFFFF_FFFF, 32'hA5A5_A5A4, 32'h5A5A_5A5A & ~32'h1, 32'h0};
      if (map[i].access != ACCESS_RW) continue;
      foreach (patterns[p]) begin
        logic [31:0] data = patterns[p];
        if (map[i].name == "INJECT_CTRL") data[0] = 1'b0;
        register_write(map[i].name, data);
        expect_register(map[i].name, data & map[i].writable, map[i].name == "INJECT_CTRL" ? inject_ctrl_writable() |
                        ~32'h000F_FFF1 : '1);
      end
      register_write(map[i].name, map[i].reset);
    end

    // Byte strobes
    register_write("INJECT_TAG_MASK0", 32'hFFFF_FFFF);
    register_write("INJECT_TAG_MASK0", 32'h0000_0000, 4'b0101);
    expect_register("INJECT_TAG_MASK0", 32'hFF00_FF00);
    register_write("INJECT_TAG_MASK0", 32'h1234_5678, 4'b1000);
    expect_register("INJECT_TAG_MASK0", 32'h1200_FF00);
    register_write("INJECT_TAG_MASK0", 32'h0000_0000, 4'b0000);
    expect_register("INJECT_TAG_MASK0", 32'h1200_FF00);
    register_write("INT_ENABLE", 32'h0000_0000, 4'b0010);
    expect_register("INT_ENABLE", 32'h0000_007E);
    register_write("INT_ENABLE", 32'hFFFF_FF00, 4'b0010);
    expect_register("INT_ENABLE", 32'h0000_017E);
    register_write("INJECT_TAG_MASK0", 32'h0);

    // Protection types are not checked
    for (int prot = 0; prot < 8; prot++) begin
      u_apb.read(APB_ADDR_W'(register_offset("CONFIG0")), value, error, 3'(prot));
      check(!error && value == config0_of_build(), $sformatf("read with PPROT %0d gave 0x%08h, PSLVERR %0d", prot,
                                                             value, error));
      u_apb.write(APB_ADDR_W'(register_offset("INJECT_DIR_MASK0")), 32'(prot + 1), error, 4'b1111, 3'(prot));
      check(!error, $sformatf("write with PPROT %0d raised PSLVERR", prot));
      expect_register("INJECT_DIR_MASK0", 32'(prot + 1));
      u_apb.write(APB_ADDR_W'(register_offset("CONFIG0")), '0, error, 4'b1111, 3'(prot));
      check(error, $sformatf("write to CONFIG0 with PPROT %0d gave no PSLVERR", prot));
    end
    register_write("INJECT_DIR_MASK0", 32'h0);

    // Writes of zero to the causes, and to every cause that is clear, change nothing
    register_write("INT_STATUS", 32'hFFFF_FFFF);
    expect_register("INT_STATUS", 32'h0);
  endtask

  static function port_counts_t port_counts();
    port_counts_t counts;
    counts.requests = u_monitor.requests_seen;
    counts.retries = u_monitor.retries_seen;
    counts.snoops = u_monitor.snoops_seen;
    counts.reads = u_mem.reads_accepted;
    counts.writes = u_mem.writes_accepted;
    return counts;
  endfunction

  static function string counter_name(int index);
    string names[11] = '{"CNT_REQUESTS", "CNT_RETRIES", "CNT_SNOOPS", "CNT_MEM_READS", "CNT_SPEC_DROPPED", "CNT_MEM_WRITES",
                         "CNT_EVICTIONS", "CNT_BACK_INVAL", "CNT_STASH_ACCEPTED", "CNT_STASH_DECLINED",
                         "CNT_STASH_DROPPED"};
    return names[index];
  endfunction

  // The names come from a function: a string array local to this task
  // crashed the simulator once the task waited on the bus
  static task read_counters(output logic [31:0] values[11]);
    for (int i = 0; i < 11; i++) register_read(counter_name(i), values[i]);
  endtask

  static task counter_rules();
    logic [31:0] prior[11];
    logic [31:0] later[11];
    port_counts_t ports_before;
    port_counts_t ports_after;
    longint line = line_of(60, 1);
    longint quiet_line = line_of(60, 2);
    int a = 0;
    int b = 1;
    logic [31:0] spec_dropped;

    // Fetch-shared from memory, fetch-owned served by a forward with its speculative read dropped, a flush
    read_counters(prior);
    ports_before = port_counts();
    agent_op(a, CMD_LOAD, line);
    settle();
    agent_op(b, CMD_STORE, line);
    settle();
    agent_op(b, CMD_EVICT, line);
    wait_quiet();
    read_counters(later);
    ports_after = port_counts();
    check(later[0] - prior[0] == ports_after.requests - ports_before.requests,
          $sformatf("CNT_REQUESTS moved by %0d, %0d requests", later[0] - prior[0], ports_after.requests - ports_before.requests));
    check(later[1] - prior[1] == ports_after.retries - ports_before.retries, "CNT_RETRIES does not match the retries sent");
    check(later[2] - prior[2] == ports_after.snoops - ports_before.snoops,
          $sformatf("CNT_SNOOPS moved by %0d, %0d snoops", later[2] - prior[2], ports_after.snoops - ports_before.snoops));
    check(later[3] - prior[3] == ports_after.reads - ports_before.reads,
          $sformatf("CNT_MEM_READS moved by %0d, %0d reads", later[3] - prior[3], ports_after.reads - ports_before.reads));
    check(later[5] - prior[5] == ports_after.writes - ports_before.writes,
          $sformatf("CNT_MEM_WRITES moved by %0d, %0d writes", later[5] - prior[5], ports_after.writes - ports_before.writes));
    check(later[6] - prior[6] == 1, $sformatf("CNT_EVICTIONS moved by %0d, expected 1", later[6] - prior[6]));
    check(later[7] == prior[7], "CNT_BACK_INVAL moved without a victim");
    for (int i = 8; i < 11; i++) check(later[i] == prior[i], $sformatf("stash counter %0d moved without a stash", i - 8));
    spec_dropped = later[4] - prior[4];

    // Without speculative reads a forwarded fetch reads nothing from memory
    register_write("CTRL", 32'h0);
    agent_op(a, CMD_STORE, quiet_line);
    wait_quiet();
    ports_before = port_counts();
    read_counters(prior);
    agent_op(b, CMD_LOAD, quiet_line);
    wait_quiet();
    read_counters(later);
    ports_after = port_counts();
    check(ports_after.reads == ports_before.reads, "a forwarded fetch read memory with speculative reads off");
    check(later[4] == prior[4], "CNT_SPEC_DROPPED moved with speculative reads off");
    register_write("CTRL", header_value("CTRL_RESET"));

    // Clear
    register_write("CTRL", header_value("CTRL_RESET") | header_value("CTRL_COUNTER_CLEAR"));
    expect_register("CTRL", header_value("CTRL_RESET"));
    read_counters(later);
    foreach (later[i]) check(later[i] == 0, $sformatf("event counter %0d reads %0d after the clear", i, later[i]));
    expect_register("SF_SINGLE_COUNT", 32'h0);

    // Checked last, so that a miss here leaves the other counters checked
    check(spec_dropped == 1, $sformatf("CNT_SPEC_DROPPED moved by %0d for one dropped speculative read", spec_dropped));
  endtask

  // A memory read error sets a cause, which the enable gates onto the interrupt
  static task cause_rules();
    longint line = line_of(60, 3);
    u_mem.error_line(line, 1'b1);
    agent_op(2, CMD_LOAD, line);
    u_mem.error_line(line, 1'b0);
    wait_log_level(1, "read error");
    expect_register("INT_STATUS", class_bit(4));
    expect_irq(1'b1, "class 4 cause, enabled");
    register_write("INT_ENABLE", 32'h0000_016E);
    expect_irq(1'b0, "class 4 cause, disabled");
    register_write("INT_STATUS", ~class_bit(4));
    expect_register("INT_STATUS", class_bit(4));
    register_write("INT_ENABLE", 32'h0000_017E);
    expect_irq(1'b1, "class 4 cause, enabled again");
    register_write("INT_STATUS", class_bit(4));
    expect_register("INT_STATUS", 32'h0);
    expect_irq(1'b0, "class 4 cause cleared");
    expect_record("read error", 4, set_of_line(line), 0, 0, line);
    expect_log_empty("after the pop");
  endtask

  static task test_regs_reset_access();
    int probes;
    logic [31:0] value;
    bit error;

    check_header();
    u_mem.order_check = 1'b0;

    // Reset with a read of ID offered in the first cycle, then the sweep
    probes = u_apb.probes;
    reset_all(6, 1'b1);
    check_probe(probes, "reset");
    check(link_up !== 1'b1, "link-up rose before the register checks");
    expect_reset_values("during the sweep", 1'b0);
    register_write("INT_ENABLE", 32'h0000_0001);
    expect_register("INT_ENABLE", 32'h0000_0001);
    check(link_up !== 1'b1, "the sweep ended before the accesses during it");
    wait_link_up();
    expect_register("STATUS", header_value("STATUS_INIT_DONE"));
    repeat (10) @(posedge clk);

    // Reset with a write offered in the first cycle
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    sph_model_init(NUM_PORTS);
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    #1;
    u_apb.write(APB_ADDR_W'(register_offset("INJECT_DIR_MASK0")), 32'h1357_9BDF, error);
    check(!error, "write in the first cycle after reset raised PSLVERR");
    check(u_apb.last_waits <= 3, $sformatf("write in the first cycle took %0d wait states", u_apb.last_waits));
    expect_register("INJECT_DIR_MASK0", 32'h1357_9BDF);
    expect_register("INT_ENABLE", 32'h0000_017E);
    register_write("INJECT_DIR_MASK0", 32'h0);
    wait_link_up();
    repeat (10) @(posedge clk);

    expect_reset_values("after link-up", 1'b1);
    access_rules();
    cause_rules();
    counter_rules();
    u_apb.read(APB_ADDR_W'(register_offset("ID")), value, error);
    check(value == ID_VALUE, "ID changed");
  endtask

  // Snoop filter errors

  // One error of each kind in a set of its own, under random traffic elsewhere.
  // Each round uses lines 1 to 4 of its set, owned as follows: line 1 in M by
  // agent 0, line 2 in E by agent 1, line 3 in S by agents 2 and 3.
  static task sf_error_round(int kind, int set);
    int a0 = 0;
    int a1 = 1;
    int a4 = 4;
    int a5 = 5;
    int a6 = 6;
    int a7 = 7;
    longint line1 = set_line(set, 1);
    longint line2 = set_line(set, 2);
    longint line3 = set_line(set, 3);
    longint line4 = set_line(set, 4);
    int way;
    int level;
    int overflow;
    logic [31:0] singles;
    logic [31:0] status;
    int retired_before;
    code_word_t tag_flip = '0;
    code_word_t dir_flip = '0;
    string what = kind == 0 ? "single-bit error" : kind == 1 ? "directory double error" : "tag double error";

    agent_op(a0, CMD_STORE, line1);
    agent_op(a1, CMD_LOAD, line2);
    agent_op(2, CMD_LOAD, line3);
    agent_op(3, CMD_LOAD, line3);
    settle();
    way_of(line1, way);
    register_read("SF_SINGLE_COUNT", singles);
    register_read("STATUS", status);
    retired_before = field_of(status, "STATUS_RETIRED_WAYS_MASK", "STATUS_RETIRED_WAYS_SHIFT");

    // Arm, then a read of line 1 rewrites its way, which takes the flip
    unique case (kind)
      0: tag_flip = code_word_t'(1) << 5;
      1: begin
        dir_flip = double_flip(2);
        sph_home_allow_recover_line(line1);
      end
      default: begin
        tag_flip = double_flip(0);
        sph_home_allow_recover_set(set);
      end
    endcase
    arm_injection(set, way, tag_flip, dir_flip);
    agent_op(a4, CMD_LOAD, line1);
    wait_injected(what);
    settle();

    // A lookup of another line of the set finds it
    agent_op(a5, CMD_LOAD, line2);
    wait_log_level(1, what);
    expect_record(what, kind, set, way, 0, kind == 2 ? 0 : line1);
    settle();
    log_status(level, overflow);
    check(level == 0, $sformatf("%s: %0d more records after the first", what, level));
    expect_register("INT_STATUS", class_bit(kind));
    expect_irq(kind != 0, $sformatf("%s with the default enables", what));

    unique case (kind)
      0: begin
        // Corrected and counted, the interrupt needs its enable, and the entry is clean again
        expect_register("SF_SINGLE_COUNT", singles + 1);
        register_write("INT_ENABLE", 32'h0000_017F);
        expect_irq(1'b1, "single-bit cause, enabled");
        register_write("INT_STATUS", class_bit(0));
        expect_irq(1'b0, "single-bit cause cleared");
        register_write("INT_ENABLE", 32'h0000_017E);
        expect_kind(set, way, DIR_EXACT, what);
        clear_watch(line1);
        agent_op(a6, CMD_LOAD, line1);
        agent_op(a7, CMD_LOAD, line3);
        settle();
        check(u_monitor.watch_snoops[SNP_RECOVER] == 0, "recover after a corrected error");
        expect_register("SF_SINGLE_COUNT", singles + 1);
        expect_log_empty("after the corrected entry was read again");
      end
      1: begin
        // Shared-by-all until the next transaction on the line recovers it
        expect_kind(set, way, DIR_SHARED_ALL, what);
        register_write("INT_ENABLE", 32'h0000_017C);
        expect_irq(1'b0, "directory cause, disabled");
        register_write("INT_ENABLE", 32'h0000_017E);
        expect_irq(1'b1, "directory cause, enabled again");
        register_write("INT_STATUS", class_bit(1));
        expect_irq(1'b0, "directory cause cleared");
        clear_watch(line1);
        agent_op(a6, CMD_STORE, line1);
        settle();
        check(u_monitor.watch_snoops[SNP_RECOVER] == NUM_PORTS,
              $sformatf("%0d recover snoops for the lost line, %0d agents", u_monitor.watch_snoops[SNP_RECOVER], NUM_PORTS));
        check(sph_home_recovers(line1) == 1, "lost line not recovered once");
        expect_state(a0, line1, ST_I);
        expect_state(a4, line1, ST_I);
        expect_state(a6, line1, ST_M);
        way_of(line1, way);
        expect_kind(set, way, DIR_EXACT, "after the recover");
        expect_log_empty("after the recover");
      end
      default: begin
        // The way is retired, its line is lost, and every miss in the set recovers
        expect_kind(set, way, DIR_RETIRED, what);
        expect_register("STATUS", header_value("STATUS_INIT_DONE") |
                        (32'(retired_before + 1) << header_value("STATUS_RETIRED_WAYS_SHIFT")));
        register_write("INT_STATUS", class_bit(2));
        expect_irq(1'b0, "tag cause cleared");
        agent_op(a4, CMD_EVICT, line1);
        clear_watch(line4);
        agent_op(a6, CMD_LOAD, line4);
        settle();
        check(u_monitor.watch_snoops[SNP_RECOVER] == NUM_PORTS,
              $sformatf("%0d recover snoops for a miss in the set, %0d agents", u_monitor.watch_snoops[SNP_RECOVER],
                        NUM_PORTS));
        expect_state(a6, line4, ST_E);
        clear_watch(line1);
        agent_op(a7, CMD_STORE, line1);
        settle();
        check(u_monitor.watch_snoops[SNP_RECOVER] == NUM_PORTS, "the lost line was not recovered");
        expect_state(a0, line1, ST_I);
        expect_state(a7, line1, ST_M);
        clear_watch(line2);
        agent_op(a4, CMD_LOAD, line2);
        check(u_monitor.watch_snoops[SNP_RECOVER] == 0, "a hit in the set recovered");
        expect_log_empty("after drops and misses in the set");
      end
    endcase
    $display("%s: %s in set 0x%03h way %0d logged and handled", test_name, what, set, way);
  endtask

  static task test_sf_error_recovery();
    background_traffic(50, 8, 1'b0, 2);
    for (int kind = 0; kind < 3; kind++) sf_error_round(kind, error_set(kind));
    repeat (500) @(posedge clk);
    traffic_off();
    wait_quiet();
    sweep_pool(50, 8);
    drain_caches();
  endtask

  // Loses the directory field of a line's entry: the flip is applied at the
  // write of the request that the caller passes, and a read of a line beside
  // it finds the error.
  static task lose_directory(longint line, int set, int agent, command_e op, int reader, longint beside);
    int way;
    way_of(line, way);
    sph_home_allow_recover_line(line);
    arm_injection(set, way, '0, double_flip(3));
    agent_op(agent, op, line);
    wait_injected("directory double error");
    settle();
    agent_op(reader, CMD_LOAD, beside);
    wait_log_level(1, "directory double error");
    expect_record("directory double error", 1, set, way, 0, line);
    register_write("INT_STATUS", class_bit(1));
    settle();
    expect_kind(set, way, DIR_SHARED_ALL, "lost directory");
  endtask

  // A writer's recover is held in the fabric while more writers queue on the line
  static task test_recover_pending_writer();
    int held = 7;
    for (int round = 0; round < 2; round++) begin
      int set = error_set(4 + round);
      longint line = set_line(set, 1);
      longint beside = set_line(set, 2);
      int a = 0;
      int b = 1;
      int c = 2;
      int writer = round == 0 ? a : 3;
      int writers[4] = '{a, b, c, writer};
      int last;

      // Agents a and b share the line when its entry is damaged
      agent_op(a, CMD_LOAD, line);
      agent_op(5, CMD_LOAD, beside);
      settle();
      lose_directory(line, set, b, CMD_LOAD, 6, beside);
      expect_state(a, line, ST_S);
      expect_state(b, line, ST_S);

      // Round 0: a upgrades; round 1: agent 3 fetches owned. Then b and c store behind it.
      clear_watch(line);
      u_fabric.hold(CH_SNP, held);
      command(writer, CMD_START_STORE, line);
      wait_pending(CH_SNP, held, line, int'(SNP_RECOVER), "recover held in the fabric");
      command(b, CMD_START_STORE, line);
      command(c, CMD_START_STORE, line);
      repeat (80) @(posedge clk);
      check(u_monitor.watch_completions.size() == 0, "a writer completed while the recover was outstanding");
      u_fabric.release_hold(CH_SNP, held);
      wait_all_idle();
      settle();

      check(u_monitor.watch_snoops[SNP_RECOVER] == NUM_PORTS,
            $sformatf("%0d recover snoops, %0d agents", u_monitor.watch_snoops[SNP_RECOVER], NUM_PORTS));
      check(completions_to(writer) == 1 && completions_to(b) == 1 && completions_to(c) == 1,
            "each writer completed once");
      check(u_monitor.watch_completions[0].dst == writer && u_monitor.watch_completions[0].op == int'(DOUT_FILL),
            "the recovering writer was not served first, by a fill");
      last = u_monitor.watch_completions[u_monitor.watch_completions.size() - 1].dst;
      expect_state(last, line, ST_M);
      foreach (writers[i]) if (writers[i] != last) expect_state(writers[i], line, ST_I);
      check(sph_home_recovers(line) == 1, "line recovered more than once");
      agent_op(held, CMD_LOAD, line);
    end
    traffic_off();
    drain_caches();
  endtask

  // An eviction that crosses a recover broadcast is absorbed and acknowledged
  // at once, and the agent answers its held recover from I afterwards
  static task test_recover_crosses_eviction();
    for (int round = 0; round < 2; round++) begin
      int set = error_set(8 + round);
      longint line = set_line(set, 1);
      longint beside = set_line(set, 2);
      int evicter = 0;
      int sharer = 1;
      int writer = 2;

      // Round 0: the evicter shares the line and drops it; round 1: it owns it in O and flushes
      agent_op(3, CMD_LOAD, beside);
      agent_op(evicter, round == 0 ? CMD_LOAD : CMD_STORE, line);
      settle();
      lose_directory(line, set, sharer, CMD_LOAD, 4, beside);
      expect_state(evicter, line, round == 0 ? ST_S : ST_O);
      expect_state(sharer, line, ST_S);

      clear_watch(line);
      u_fabric.hold(CH_SNP, evicter);
      command(writer, CMD_START_STORE, line);
      wait_pending(CH_SNP, evicter, line, int'(SNP_RECOVER), "recover to the evicting agent held in the fabric");
      agent_op(evicter, CMD_EVICT, line);
      u_fabric.release_hold(CH_SNP, evicter);
      wait_all_idle();
      settle();

      check(u_monitor.watch_snoops[SNP_RECOVER] == NUM_PORTS,
            $sformatf("%0d recover snoops, %0d agents", u_monitor.watch_snoops[SNP_RECOVER], NUM_PORTS));
      check(completions_to(writer) == 1, "the writer did not complete once");
      check(sph_home_recovers(line) == 1, "line recovered more than once");
      expect_state(writer, line, ST_M);
      expect_state(evicter, line, ST_I);
      expect_state(sharer, line, ST_I);
      agent_op(5, CMD_LOAD, line);
    end
    drain_caches();
  endtask

  // Dirty data from a recover goes to memory when the request does not end in M
  static task test_recover_dirty_to_memory();
    for (int round = 0; round < 2; round++) begin
      int set = error_set(6 + round);
      longint line = set_line(set, 1);
      longint beside = set_line(set, 2);
      int owner = 0;
      int reader = 2;
      longint version;

      // Round 0 loses an M owner, round 1 an O owner with a sharer
      agent_op(3, CMD_LOAD, beside);
      if (round == 0) begin
        agent_op(1, CMD_LOAD, line);
        settle();
        lose_directory(line, set, owner, CMD_STORE, 4, beside);
        expect_state(owner, line, ST_M);
        agent_op(owner, CMD_STORE, line);
      end else begin
        agent_op(owner, CMD_STORE, line);
        settle();
        lose_directory(line, set, 5, CMD_LOAD, 4, beside);
        expect_state(owner, line, ST_O);
        expect_state(5, line, ST_S);
      end
      get_version(owner, line, version);

      // A fetch-shared recovers the dirty data and ends in E, then drops without data
      clear_watch(line);
      agent_op(reader, CMD_LOAD, line);
      settle();
      check(u_monitor.watch_snoops[SNP_RECOVER] == NUM_PORTS, "the lost line was not recovered");
      expect_state(owner, line, ST_I);
      expect_state(5, line, ST_I);
      expect_state(reader, line, ST_E);
      agent_op(reader, CMD_EVICT, line);
      wait_quiet();
      expect_memory(line, version);
      check(sph_model_check_idle() == 0, "memory is stale after the recovered line was dropped clean");
    end
  endtask

  // Error log

  static task read_error(int agent_id, longint line);
    u_mem.error_line(line, 1'b1);
    agent_op(agent_id, CMD_LOAD, line);
    u_mem.error_line(line, 1'b0);
  endtask

  static task test_error_log_overflow();
    int depth = int'(header_value("ERR_LOG_DEPTH"));
    int level;
    int overflow;
    longint lines[12];
    for (int k = 0; k < 12; k++) lines[k] = line_of(61, k + 1);
    check(depth == 8, $sformatf("header gives a log depth of %0d, the specification 8", depth));

    // Ten errors into a log of eight
    for (int k = 0; k < 10; k++) begin
      read_error(k % NUM_PORTS, lines[k]);
      repeat (20) @(posedge clk);
    end
    log_status(level, overflow);
    check(level == 8 && overflow == 2, $sformatf("after 10 errors the log holds %0d with %0d lost", level, overflow));
    expect_register("INT_STATUS", class_bit(4) | header_value("INT_LOG_OVERFLOW"));
    expect_irq(1'b1, "log overflow");
    register_write("INT_ENABLE", 32'h0000_006E);
    expect_irq(1'b0, "read errors and overflow disabled");
    register_write("INT_ENABLE", 32'h0000_0100);
    expect_irq(1'b1, "overflow alone enabled");
    register_write("INT_ENABLE", 32'h0000_017E);

    // Pops come in order, and new errors fill the room they make
    for (int k = 0; k < 3; k++) expect_record($sformatf("record %0d", k), 4, set_of_line(lines[k]), 0, 0, lines[k]);
    for (int k = 10; k < 12; k++) begin
      read_error(k % NUM_PORTS, lines[k]);
      repeat (20) @(posedge clk);
    end
    log_status(level, overflow);
    check(level == 7 && overflow == 2, $sformatf("after two more errors the log holds %0d with %0d lost", level, overflow));

    // Clearing the count leaves the records and the cause alone
    register_write("ERR_LOG_CTRL", header_value("ERR_LOG_CTRL_CLEAR_OVERFLOW"));
    log_status(level, overflow);
    check(level == 7 && overflow == 0, $sformatf("after the clear the log holds %0d with %0d lost", level, overflow));
    expect_register("INT_STATUS", class_bit(4) | header_value("INT_LOG_OVERFLOW"));
    for (int k = 3; k < 8; k++) expect_record($sformatf("record %0d", k), 4, set_of_line(lines[k]), 0, 0, lines[k]);
    for (int k = 10; k < 12; k++) expect_record($sformatf("record %0d", k), 4, set_of_line(lines[k]), 0, 0, lines[k]);
    expect_log_empty("after every pop");
    log_pop();
    log_status(level, overflow);
    check(level == 0 && overflow == 0, "a pop of the empty log changed it");

    register_write("INT_STATUS", header_value("INT_LOG_OVERFLOW"));
    expect_irq(1'b1, "read error cause still set");
    register_write("INT_STATUS", class_bit(4));
    expect_irq(1'b0, "every cause cleared");
    expect_register("INT_STATUS", 32'h0);
  endtask

  // Memory error responses
  static function longint drain_key(int error_class, longint line);
    return longint'(error_class) * 64'h100_0000_0000 + line;
  endfunction

  static task drain_log();
    int level;
    int overflow;
    bit valid;
    error_record_t record;
    log_status(level, overflow);
    if (overflow != 0) begin
      drained_lost += overflow;
      register_write("ERR_LOG_CTRL", header_value("ERR_LOG_CTRL_CLEAR_OVERFLOW"));
    end
    for (int k = 0; k < level; k++) begin
      log_head(valid, record);
      check(valid, "log level above zero with no valid head");
      check(record.way == 0 && record.agent == 0 && record.set == set_of_line(record.line),
            $sformatf("memory error record %s", record_text(record)));
      drained_records[drain_key(record.error_class, record.line)]++;
      drained_total++;
      log_pop();
    end
  endtask

  static task test_axi_error_responses();
    longint read_line = line_of(62, 1);
    longint decode_line = line_of(62, 2);
    longint write_line = line_of(62, 3);
    longint version;
    int errors;

    // A read error and a decode error: the data arrives unchanged
    read_error(0, read_line);
    wait_log_level(1, "read SLVERR");
    expect_record("read SLVERR", 4, set_of_line(read_line), 0, 0, read_line);
    u_mem.decerr_pct = 100;
    read_error(1, decode_line);
    wait_log_level(1, "read DECERR");
    expect_record("read DECERR", 4, set_of_line(decode_line), 0, 0, decode_line);

    // A write error counts as done, and memory keeps the data
    agent_op(2, CMD_STORE, write_line);
    get_version(2, write_line, version);
    u_mem.decerr_pct = 0;
    u_mem.error_line(write_line, 1'b1);
    agent_op(2, CMD_EVICT, write_line);
    wait_quiet();
    u_mem.error_line(write_line, 1'b0);
    wait_log_level(1, "write SLVERR");
    expect_record("write SLVERR", 5, set_of_line(write_line), 0, 0, write_line);
    expect_memory(write_line, version);
    agent_op(3, CMD_LOAD, write_line);
    expect_register("INT_STATUS", class_bit(4) | class_bit(5));
    register_write("INT_STATUS", class_bit(4) | class_bit(5));
    expect_irq(1'b0, "memory error causes cleared");

    // Random traffic with random error responses of both kinds
    drained_records.delete();
    drained_total = 0;
    drained_lost = 0;
    u_mem.clear_error_record();
    u_mem.decerr_pct = 50;
    for (int a = 0; a < NUM_PORTS; a++) begin
      knobs[a] = random_knobs(63, 12);
      command(a, CMD_CONFIGURE);
    end
    begin
      mem_knobs_t memory = random_memory();
      memory.read_error_pct = 8;
      memory.write_error_pct = 8;
      u_fabric.configure(random_fabric(8));
      u_mem.configure(memory);
    end
    for (int elapsed = 0; elapsed < plusarg_int("CYCLES", 4000); elapsed += 100) begin
      repeat (100) @(posedge clk);
      drain_log();
    end
    traffic_off();
    wait_quiet();
    drain_log();

    errors = u_mem.read_error_lines.size() + u_mem.write_error_lines.size();
    $display("%s: %0d read and %0d write error responses, %0d records, %0d lost", test_name, u_mem.read_error_lines.size(),
             u_mem.write_error_lines.size(), drained_total, drained_lost);
    check(errors > 0, "no error response was sent");
    check(drained_total + drained_lost == errors,
          $sformatf("%0d records and %0d lost for %0d error responses", drained_total, drained_lost, errors));
    if (drained_lost == 0) begin
      foreach (u_mem.read_error_lines[i]) begin
        longint key = drain_key(4, u_mem.read_error_lines[i]);
        check(drained_records.exists(key) && drained_records[key] > 0,
              $sformatf("read error of line 0x%0h not logged", u_mem.read_error_lines[i]));
        drained_records[key]--;
      end
      foreach (u_mem.write_error_lines[i]) begin
        longint key = drain_key(5, u_mem.write_error_lines[i]);
        check(drained_records.exists(key) && drained_records[key] > 0,
              $sformatf("write error of line 0x%0h not logged", u_mem.write_error_lines[i]));
        drained_records[key]--;
      end
    end
    u_mem.configure(random_memory());
    u_mem.decerr_pct = 0;
    register_write("INT_STATUS", 32'hFFFF_FFFF);
    sweep_pool(63, 12);
  endtask

  // Protocol errors, sent through the fabric by the last agent's port while its
  // own agent stays idle. The monitor's books are kept level by hand for each
  // flit that breaks the protocol on purpose.

  static task send_request_flit(int agent_id, int op, int txn, bit resend, longint line);
    packet_t packet;
    packet = u_fabric.blank(CH_REQ, agent_id, -1, op, line);
    packet.req.op = req_op_e'(op);
    packet.req.src = agent_t'(agent_id);
    packet.req.txn = txn_t'(txn);
    packet.req.resend = resend;
    packet.req.line = line_addr_t'(line);
    u_fabric.push(packet);
  endtask

  static task send_response_flit(int agent_id, rin_op_e op, int hid, state_e state);
    packet_t packet;
    packet = u_fabric.blank(CH_RSP_IN, agent_id, -1, int'(op), -1);
    packet.rsp_in.op = op;
    packet.rsp_in.src = agent_t'(agent_id);
    packet.rsp_in.hid = hid_t'(hid);
    packet.rsp_in.state = state;
    u_fabric.push(packet);
  endtask

  // Takes a packet for the agent out of the fabric prior it is delivered
  static task swallow(channel_e channel, int agent_id, longint line, int op, output packet_t packet, input string what);
    int waited = 0;
    forever begin
      int found = -1;
      foreach (u_fabric.pool[channel][i]) begin
        if (found < 0 && u_fabric.pool[channel][i].dst == agent_id && u_fabric.pool[channel][i].line == line &&
            u_fabric.pool[channel][i].op == op) begin
          found = i;
        end
      end
      if (found >= 0) begin
        packet = u_fabric.pool[channel][found];
        u_fabric.pool[channel].delete(found);
        return;
      end
      @(posedge clk);
      waited++;
      if (waited > 3000) $fatal(1, "%s: no %s for agent %0d after %0d cycles", test_name, what, agent_id, waited);
    end
  endtask

  static function int held_snoop_hid(int agent_id, longint line);
    foreach (u_fabric.pool[CH_SNP][i]) begin
      if (u_fabric.pool[CH_SNP][i].dst == agent_id && u_fabric.pool[CH_SNP][i].line == line) begin
        return int'(u_fabric.pool[CH_SNP][i].snp.hid);
      end
    end
    return -1;
  endfunction

  static task wait_link_quiet(int cycles = 40);
    repeat (cycles) @(posedge clk);
  endtask

  static task wait_state(int agent_id, longint line, state_e expected, string what, int timeout = 4000);
    state_e state;
    int waited = 0;
    forever begin
      get_state(agent_id, line, state);
      if (state == expected) break;
      repeat (10) @(posedge clk);
      waited += 10;
      check(waited < timeout, $sformatf("%s: agent %0d line 0x%0h still in %s", what, agent_id, line, state.name()));
    end
  endtask

  static task expect_protocol_record(string what, int agent_id, longint line);
    wait_log_level(1, what);
    expect_record(what, 3, set_of_line(line), 0, agent_id, line);
    expect_register("INT_STATUS", class_bit(3), class_bit(3));
    expect_irq(1'b1, what);
    register_write("INT_STATUS", class_bit(3));
    expect_irq(1'b0, $sformatf("%s, cause cleared", what));
  endtask

  // The phantom drops a line it holds and its drop-ack is taken out of the fabric
  static task phantom_drop(longint line, int txn);
    packet_t packet;
    u_fabric.hold(CH_RSP_OUT, PHANTOM);
    send_request_flit(PHANTOM, int'(REQ_DROP), txn, 1'b0, line);
    swallow(CH_RSP_OUT, PHANTOM, line, int'(ROUT_DROP_ACK), packet, "drop-ack");
    u_fabric.release_hold(CH_RSP_OUT, PHANTOM);
  endtask

  static task test_protocol_errors();
    longint idle_line = line_of(64, 1);
    longint busy_line = line_of(64, 2);
    longint bad_op_line = line_of(64, 3);
    longint resend_line = line_of(64, 4);
    int a = 0;
    int b = 1;
    int c = 2;
    int hid;
    int key;
    packet_t fill;
    packet_t ignored;
    bit bad;
    longint unsigned version;

    background_traffic(65, 8, 1'b1, 1);

    // A drop from an agent that holds nothing
    sph_home_expect_stray(PHANTOM, idle_line);
    phantom_drop(idle_line, 201);
    expect_protocol_record("drop from an unlisted agent", PHANTOM, idle_line);

    // An answer and a done-ack to a tracker that asked the phantom for neither,
    // while the tracker waits for a held kill
    u_home_check.stray_agent = PHANTOM;
    agent_op(a, CMD_LOAD, busy_line);
    agent_op(c, CMD_LOAD, busy_line);
    settle();
    clear_watch(busy_line);
    u_fabric.hold(CH_SNP, a);
    command(b, CMD_START_STORE, busy_line);
    wait_pending(CH_SNP, a, busy_line, int'(SNP_KILL), "kill held in the fabric");
    hid = held_snoop_hid(a, busy_line);
    key = u_monitor.hid_key(PHANTOM, hid);
    u_monitor.snoops_open[key] = 1;
    send_response_flit(PHANTOM, RIN_SNOOP_ACK, hid, ST_I);
    expect_protocol_record("answer no snoop asked for", PHANTOM, busy_line);
    u_monitor.request_of_hid[key] = u_monitor.request_key(PHANTOM, 250);
    send_response_flit(PHANTOM, RIN_DONE_ACK, hid, ST_I);
    expect_protocol_record("done-ack no completion asked for", PHANTOM, busy_line);
    u_home_check.stray_agent = -1;
    check(completions_to(b) == 0, "the writer completed before its kill was answered");
    u_fabric.release_hold(CH_SNP, a);
    wait_state(b, busy_line, ST_M, "writer after its kill was answered");

    // A request with an unused op code
    for (int op = 5; op < 8; op++) begin
      int waited = 0;
      send_request_flit(PHANTOM, op, 210 + op, 1'b0, bad_op_line + longint'(op) * STRIDE);
      while (!u_monitor.requests.exists(u_monitor.request_key(PHANTOM, 210 + op))) begin
        @(posedge clk);
        waited++;
        if (waited > 1000) $fatal(1, "%s: request with op code %0d never reached the slice", test_name, op);
      end
      u_monitor.requests.delete(u_monitor.request_key(PHANTOM, 210 + op));
      expect_protocol_record($sformatf("op code %0d", op), PHANTOM, bad_op_line + longint'(op) * STRIDE);
    end

    // A resend with no grant is served as a new request
    key = u_monitor.request_key(PHANTOM, 220);
    u_monitor.requests[key].agent = PHANTOM;
    u_monitor.requests[key].op = int'(REQ_FETCH_SHARED);
    u_monitor.requests[key].line = resend_line;
    u_monitor.requests[key].first_arrival = u_monitor.cycle;
    u_monitor.requests[key].last_arrival = u_monitor.cycle;
    u_monitor.requests[key].retries = 1;
    u_monitor.requests[key].completed = 1'b0;
    u_monitor.requests[key].hid = -1;
    u_monitor.requests[key].served_before = 0;
    u_fabric.hold(CH_DAT_OUT, PHANTOM);
    send_request_flit(PHANTOM, int'(REQ_FETCH_SHARED), 220, 1'b1, resend_line);
    swallow(CH_DAT_OUT, PHANTOM, resend_line, int'(DOUT_FILL), fill, "fill of the resent request");
    u_fabric.release_hold(CH_DAT_OUT, PHANTOM);
    version = sph_tb_agent_pkg::pattern_decode(resend_line, fill.dat_out[0].data, fill.dat_out[1].data, bad);
    check(!bad && fill.dat_out[0].state == ST_E, $sformatf("resent request got state %s, pattern bad %0d",
                                                           fill.dat_out[0].state.name(), bad));
    sph_model_check_data(PHANTOM, resend_line, longint'(version));
    sph_model_set_state(PHANTOM, resend_line, int'(ST_E));
    send_response_flit(PHANTOM, RIN_DONE_ACK, int'(fill.dat_out[0].hid), ST_I);
    expect_protocol_record("resend without a grant", PHANTOM, resend_line);
    wait_link_quiet();
    phantom_drop(resend_line, 221);
    sph_model_set_state(PHANTOM, resend_line, int'(ST_I));
    expect_log_empty("after the phantom's own drop");

    // The slice keeps running
    repeat (1000) @(posedge clk);
    traffic_off();
    wait_all_idle();
    sweep_pool(65, 8);
    agent_op(c, CMD_LOAD, busy_line);
    expect_log_empty("at the end");
  endtask

  // Reset with APB transfers under way
  static task apb_background();
    register_t map[$];
    register_map(map);
    while (apb_background_on) begin
      logic [31:0] value;
      bit error;
      int pick = $urandom % map.size();
      bit write_access = 1'b0;
      if (map[pick].access == ACCESS_RW && map[pick].name != "INJECT_CTRL") write_access = chance(50);
      if (write_access) begin
        u_apb.write(APB_ADDR_W'(map[pick].offset), $urandom, error);
      end else begin
        u_apb.read(APB_ADDR_W'(map[pick].offset), value, error);
      end
      apb_background_transfers++;
      repeat ($urandom % 3) @(posedge clk);
    end
  endtask

  static task test_reset_mid_traffic_apb();
    int probes;
    longint first_line;
    int aborted;

    // The I/O master's first-cycle write after each reset reaches memory with new data
    u_mem.order_check = 1'b0;

    for (int round = 0; round < 2; round++) begin
      mem_knobs_t memory = random_memory();
      memory.read_error_pct = 5;
      u_fabric.configure(random_fabric(16));
      u_mem.configure(memory);
      for (int a = 0; a < NUM_PORTS; a++) begin
        knobs[a] = random_knobs(70 + round, 8);
        command(a, CMD_CONFIGURE);
      end
      apb_background_on = 1'b1;
      fork
        apb_background();
      join_none
      repeat (1200 + $urandom % 800) @(posedge clk);

      // Reset lands on the setup phase in round 0 and on the access phase in round 1
      do begin
        @(posedge clk);
        #2;
      end while (!(round == 0 ? u_apb.in_setup() : u_apb.in_access()));
      aborted = u_apb.aborted;
      rst_n <= 1'b0;
      apb_background_on = 1'b0;
      repeat (2) @(posedge clk);
      sph_model_init(NUM_PORTS);
      while (u_apb.busy) @(posedge clk);
      check(u_apb.aborted == aborted + 1, "the transfer under way at the reset was not cut off");
      u_apb.offer_in_reset(APB_ADDR_W'(register_offset("ID")), 4);
      check(irq === 1'b0, "interrupt high in reset");
      probes = u_apb.probes;
      rst_n <= 1'b1;
      junk <= 1'b1;
      @(posedge clk);
      junk <= 1'b0;
      traffic_off();
      u_mem.configure(random_memory());

      // The first access, then every register back at its reset value during the sweep
      while (u_apb.busy) @(posedge clk);
      check_probe(probes, $sformatf("reset %0d", round));
      expect_reset_values($sformatf("after reset %0d", round), 1'b0);
      check(link_up !== 1'b1, "link-up rose before the register checks");
      check(irq === 1'b0, "interrupt high after the reset");

      // First agent access later link-up
      first_line = line_of(72 + round, 1);
      command(round % NUM_PORTS, CMD_LOAD, first_line);
      wait_link_up();
      expect_register("STATUS", header_value("STATUS_INIT_DONE"));
      wait_agent(round % NUM_PORTS);
      expect_held(round % NUM_PORTS, first_line);
      agent_op((round + 1) % NUM_PORTS, CMD_STORE, first_line);
      expect_state((round + 1) % NUM_PORTS, first_line, ST_M);
    end
    $display("%s: %0d background APB transfers, %0d cut off by a reset", test_name, apb_background_transfers,
             u_apb.aborted);
    for (int a = 0; a < NUM_PORTS; a++) begin
      knobs[a] = random_knobs(74, 8);
      command(a, CMD_CONFIGURE);
    end
    repeat (1500) @(posedge clk);
    traffic_off();
    wait_all_idle();
    sweep_pool(74, 8);
    expect_log_empty("at the end");
  endtask

  // With speculative reads off, a fetch to an idle line reads memory after
  // its lookup, and that read must still leave by cycle 6
  static task measure_read_latency(int agent_id, command_e op, longint line);
    measure_latency(agent_id, op, line, 1'b0, 1'b0);
    $display("%s: agent %0d %s line 0x%0h: memory read at cycle %0d", test_name, agent_id, op.name(), line,
             u_monitor.latency_ar[line]);
  endtask

  static task test_latency_no_spec_read();
    mem_knobs_t mem_knobs = mem_default_knobs();
    mem_knobs.fixed = 1'b1;
    mem_knobs.fixed_latency = 20;
    u_mem.configure(mem_knobs);
    register_write("CTRL", 32'h0);
    expect_register("CTRL", 32'h0);
    for (int round = 0; round < 3; round++) begin
      longint a_line = line_of(3, 16 * round + 4);
      longint b_line = line_of(3, 16 * round + 5);
      int first = (5 * round) % NUM_PORTS;
      int second = (first + 1) % NUM_PORTS;
      int third = (first + 2) % NUM_PORTS;

      // Fetch-shared with no holders, then with an E owner, then fetch-owned over two sharers
      measure_read_latency(first, CMD_LOAD, a_line);
      measure_latency(second, CMD_LOAD, a_line, 1'b1, 1'b0);
      measure_latency(third, CMD_STORE, a_line, 1'b1, 1'b0);

      // Fetch-owned with no holders
      measure_read_latency(first, CMD_STORE, b_line);
    end
    register_write("CTRL", header_value("CTRL_RESET"));
  endtask

  // Protocol errors on the data link, and answers that no snoop asked for
  static task send_data_packet(int agent_id, din_op_e op, int txn, int hid, state_e state, longint line,
                               logic [AXI_DATA_W*BEATS_PER_LINE-1:0] data);
    packet_t packet;
    packet = u_fabric.blank(CH_DAT_IN, agent_id, -1, int'(op), line);
    for (int beat = 0; beat < int'(BEATS_PER_LINE); beat++) begin
      packet.dat_in[beat].op = op;
      packet.dat_in[beat].src = agent_t'(agent_id);
      packet.dat_in[beat].txn = txn_t'(txn);
      packet.dat_in[beat].hid = hid_t'(hid);
      packet.dat_in[beat].state = state;
      packet.dat_in[beat].line = line_addr_t'(line);
      packet.dat_in[beat].beat = beat[0];
      packet.dat_in[beat].data = data[beat*AXI_DATA_W+:AXI_DATA_W];
    end
    u_fabric.push(packet);
  endtask

  // The phantom flushes a line it does not hold, with the data that memory
  // holds, so the write it causes leaves memory as it was
  static task phantom_flush(longint line, int txn);
    packet_t packet;
    int waited = 0;
    check(!u_mem.last_b_cycle.exists(line), $sformatf("line 0x%0h was written before the flush", line));
    u_fabric.hold(CH_RSP_OUT, PHANTOM);
    send_data_packet(PHANTOM, DIN_FLUSH, txn, 0, ST_M, line, u_mem.read_line(line));
    swallow(CH_RSP_OUT, PHANTOM, line, int'(ROUT_DROP_ACK), packet, "drop-ack of the flush");
    u_fabric.release_hold(CH_RSP_OUT, PHANTOM);
    while (!u_mem.last_b_cycle.exists(line)) begin
      @(posedge clk);
      waited++;
      check(waited < 4000, $sformatf("flush of line 0x%0h from an unlisted agent not written to memory", line));
    end
  endtask

  static task test_protocol_errors_data_link();
    longint idle_line = line_of(66, 1);
    longint shared_line = line_of(66, 2);
    longint recall_line = line_of(66, 3);
    longint forward_line = line_of(66, 4);
    int a = 0;
    int b = 1;
    int c = 2;
    int d = 3;
    int hid;
    int key;
    logic [AXI_DATA_W*BEATS_PER_LINE-1:0] bogus = {16{32'hA5A5_5A5A}};

    background_traffic(67, 8, 1'b1, 1);

    // A flush of a line that no cache holds
    sph_home_expect_stray(PHANTOM, idle_line);
    phantom_flush(idle_line, 230);
    expect_protocol_record("flush of a line with no entry", PHANTOM, idle_line);

    // A flush of a shared line that the entry does not list, which keeps both sharers listed
    agent_op(a, CMD_LOAD, shared_line);
    agent_op(c, CMD_LOAD, shared_line);
    settle();
    sph_home_expect_stray(PHANTOM, shared_line);
    phantom_flush(shared_line, 231);
    expect_protocol_record("flush from an unlisted agent", PHANTOM, shared_line);
    clear_watch(shared_line);
    agent_op(d, CMD_STORE, shared_line);
    settle();
    check(snoops_to(a) == 1 && snoops_to(c) == 1 && snoops_to(PHANTOM) == 0,
          $sformatf("write after the stray flush snooped agent %0d %0d times, agent %0d %0d times, the phantom %0d times",
                    a, snoops_to(a), c, snoops_to(c), snoops_to(PHANTOM)));
    expect_state(a, shared_line, ST_I);
    expect_state(c, shared_line, ST_I);
    expect_state(d, shared_line, ST_M);

    // Snoop-data with the home id of a recall held in the fabric. The writer
    // must wait for the owner's own data.
    u_home_check.stray_agent = PHANTOM;
    agent_op(a, CMD_STORE, recall_line);
    agent_op(c, CMD_LOAD, recall_line);
    settle();
    clear_watch(recall_line);
    u_fabric.hold(CH_SNP, a);
    command(b, CMD_START_STORE, recall_line);
    wait_pending(CH_SNP, a, recall_line, int'(SNP_RECALL), "recall held in the fabric");
    hid = held_snoop_hid(a, recall_line);
    key = u_monitor.hid_key(PHANTOM, hid);
    u_monitor.snoops_open[key] = 1;
    send_data_packet(PHANTOM, DIN_SNOOP_DATA, 0, hid, ST_M, recall_line, bogus);
    expect_protocol_record("snoop-data no snoop asked for", PHANTOM, recall_line);
    check(completions_to(b) == 0, "the writer completed before the owner's recall was answered");
    u_fabric.release_hold(CH_SNP, a);
    wait_state(b, recall_line, ST_M, "writer after the recall was answered");
    settle();
    check(completions_to(b) == 1, "the writer did not get exactly one completion");
    expect_state(a, recall_line, ST_I);
    expect_state(c, recall_line, ST_I);
    expect_log_empty("after the owner's recall answer");

    // Forward-done with the home id of a forward held in the fabric
    agent_op(a, CMD_STORE, forward_line);
    settle();
    clear_watch(forward_line);
    u_fabric.hold(CH_SNP, a);
    command(d, CMD_START_LOAD, forward_line);
    wait_pending(CH_SNP, a, forward_line, int'(SNP_FWD_SHARED), "forward held in the fabric");
    hid = held_snoop_hid(a, forward_line);
    key = u_monitor.hid_key(PHANTOM, hid);
    u_monitor.snoops_open[key] = 1;
    send_response_flit(PHANTOM, RIN_FWD_DONE, hid, ST_O);
    expect_protocol_record("forward-done no snoop asked for", PHANTOM, forward_line);
    u_home_check.stray_agent = -1;
    check(completions_to(d) == 0, "the reader completed before the owner forwarded");
    u_fabric.release_hold(CH_SNP, a);
    wait_state(d, forward_line, ST_S, "reader after the owner forwarded");
    settle();
    check(completions_to(d) == 1, "the reader did not get exactly one completion");
    expect_state(a, forward_line, ST_O);
    expect_log_empty("after the owner's forward-done");

    // The slice keeps running, and every data-link credit comes back
    repeat (1000) @(posedge clk);
    traffic_off();
    wait_all_idle();
    sweep_pool(67, 8);
    agent_op(c, CMD_LOAD, forward_line);
    expect_log_empty("at the end");
  endtask

  // A reset in mid-traffic clears the snoop filter's error state: a retired
  // way, a shared-by-all entry and an armed injection that has not fired.
  // Memory keeps its data over the reset while the model restarts, so every
  // line used after it was never written.
  static task test_reset_clears_sf_errors();
    int retired_set = error_set(0);
    int lost_set = error_set(1);
    int armed_set = error_set(2);
    longint retired_line = set_line(retired_set, 1);
    longint neighbour_line = set_line(retired_set, 2);
    longint lost_line = set_line(lost_set, 1);
    longint beside_line = set_line(lost_set, 2);
    longint armed_line = set_line(armed_set, 1);
    int way;

    background_traffic(75, 8, 1'b0, 2);

    // Retire a way with a tag double error
    agent_op(0, CMD_STORE, retired_line);
    agent_op(1, CMD_LOAD, neighbour_line);
    settle();
    way_of(retired_line, way);
    sph_home_allow_recover_set(retired_set);
    arm_injection(retired_set, way, double_flip(0), '0);
    agent_op(4, CMD_LOAD, retired_line);
    wait_injected("tag double error");
    settle();
    agent_op(5, CMD_LOAD, neighbour_line);
    wait_log_level(1, "tag double error");
    expect_record("tag double error", 2, retired_set, way, 0, 0);
    register_write("INT_STATUS", class_bit(2));
    expect_register("STATUS", header_value("STATUS_INIT_DONE") | (32'(1) << header_value("STATUS_RETIRED_WAYS_SHIFT")));

    // Lose a directory field, and arm an injection that no write takes
    agent_op(2, CMD_LOAD, lost_line);
    agent_op(3, CMD_LOAD, lost_line);
    settle();
    lose_directory(lost_line, lost_set, 6, CMD_LOAD, 7, beside_line);
    agent_op(6, CMD_LOAD, armed_line);
    settle();
    way_of(armed_line, way);
    arm_injection(armed_set, way, code_word_t'(1) << 5, '0);
    expect_register("INJECT_CTRL", header_value("INJECT_CTRL_ARM"), header_value("INJECT_CTRL_ARM"));
    repeat (200 + $urandom % 200) @(posedge clk);

    // Reset in mid-traffic
    reset_all(6, 1'b1);
    traffic_off();
    wait_link_up();
    repeat (20) @(posedge clk);
    expect_register("STATUS", header_value("STATUS_INIT_DONE"));
    expect_register("INJECT_CTRL", 32'h0);
    expect_log_empty("after the reset");

    // Every way of both sets takes a new line with no victim and no recover,
    // and the lost line misses like any other
    clear_watch(lost_line);
    for (int k = 0; k < SET_WAYS; k++) begin
      command(k % NUM_PORTS, CMD_LOAD, set_line(retired_set, 16 + k));
      command((k + 1) % NUM_PORTS, CMD_LOAD, set_line(armed_set, 16 + k));
    end
    for (int a = 0; a < NUM_PORTS; a++) wait_agent(a);
    agent_op(0, CMD_LOAD, lost_line);
    settle();
    check(u_monitor.watch_snoops[SNP_RECOVER] == 0, "the lost line was recovered after the reset");
    expect_register("CNT_SNOOPS", 32'h0);
    expect_register("CNT_BACK_INVAL", 32'h0);
    for (int k = 0; k < SET_WAYS; k++) begin
      expect_held(k % NUM_PORTS, set_line(retired_set, 16 + k));
      expect_held((k + 1) % NUM_PORTS, set_line(armed_set, 16 + k));
    end

    // Drops read both sets again and find no error
    for (int k = 0; k < SET_WAYS; k++) begin
      command(k % NUM_PORTS, CMD_EVICT, set_line(retired_set, 16 + k));
      command((k + 1) % NUM_PORTS, CMD_EVICT, set_line(armed_set, 16 + k));
    end
    for (int a = 0; a < NUM_PORTS; a++) wait_agent(a);
    wait_quiet();
    expect_register("STATUS", header_value("STATUS_INIT_DONE"));
    expect_log_empty("after the drops");
  endtask

  // A single-bit error in the directory field of an owned line, found by the
  // next request's own lookup. The owner pointer (first round) or its valid
  // bit (second) is flipped, so a request that used the stored field would
  // snoop the wrong agent or read stale memory.
  static task test_sf_single_error_directory();
    int set = error_set(3);
    int owner_bit = int'(SF_DIR_W) - 4 - int'(AGENT_W);
    int way;
    logic [31:0] singles;

    background_traffic(76, 8, 1'b0, 2);
    register_read("SF_SINGLE_COUNT", singles);
    for (int round = 0; round < 2; round++) begin
      longint line = set_line(set, 1 + round);
      string what = round == 0 ? "owner pointer flipped" : "owner valid flipped";

      agent_op(0, CMD_STORE, line);
      settle();
      way_of(line, way);
      arm_injection(set, way, '0, code_word_t'(1) << (owner_bit + int'(AGENT_W) * round));
      agent_op(4, CMD_LOAD, line);
      wait_injected(what);
      settle();

      // The writer must recall the true owner and kill the sharer
      clear_watch(line);
      agent_op(6, CMD_STORE, line);
      settle();
      check(snoops_total() == 2 && snoops_to(0) == 1 && snoops_to(4) == 1,
            $sformatf("%s: %0d snoops, %0d to the owner, %0d to the sharer", what, snoops_total(), snoops_to(0),
                      snoops_to(4)));
      expect_state(0, line, ST_I);
      expect_state(4, line, ST_I);
      expect_state(6, line, ST_M);
      wait_log_level(1, what);
      expect_record(what, 0, set, way, 0, line);
      expect_register("SF_SINGLE_COUNT", singles + 32'(round + 1));
      expect_register("INT_STATUS", class_bit(0));
      register_write("INT_STATUS", class_bit(0));
      expect_log_empty(what);
    end
    repeat (500) @(posedge clk);
    traffic_off();
    wait_quiet();
    sweep_pool(76, 8);
  endtask

  // A tag double-bit error found by a miss. The miss that reads the damaged
  // way must recover like every later miss in the set, because the lost line
  // may be its own. Round 0 misses on the lost line itself, round 1 on a line
  // that was never cached.
  static task test_tag_error_found_by_miss();
    string what = "tag double error";
    for (int round = 0; round < 2; round++) begin
      int set = error_set(10 + round);
      longint lost = set_line(set, 1);
      longint shared = set_line(set, 2);
      longint cold = set_line(set, 3);
      longint missed = round == 0 ? lost : cold;
      int owner = 0;
      int reader = 4;
      int requester = 6;
      int way;
      int retired_before;
      logic [31:0] status;

      // The lost line is held in O and S when its way takes the flip
      agent_op(owner, CMD_STORE, lost);
      agent_op(1, CMD_LOAD, shared);
      settle();
      way_of(lost, way);
      register_read("STATUS", status);
      retired_before = field_of(status, "STATUS_RETIRED_WAYS_MASK", "STATUS_RETIRED_WAYS_SHIFT");
      sph_home_allow_recover_set(set);
      arm_injection(set, way, double_flip(0), '0);
      agent_op(reader, CMD_LOAD, lost);
      wait_injected(what);
      settle();
      expect_log_empty($sformatf("round %0d: before the miss", round));

      // The first lookup of the set after the flip is the miss
      clear_watch(missed);
      if (round == 0) agent_op(requester, CMD_STORE, missed);
      else agent_op(requester, CMD_LOAD, missed);
      settle();
      check(u_monitor.watch_snoops[SNP_RECOVER] == NUM_PORTS,
            $sformatf("round %0d: the miss that found the error sent %0d recover snoops, %0d agents", round,
                      u_monitor.watch_snoops[SNP_RECOVER], NUM_PORTS));
      wait_log_level(1, what);
      expect_record($sformatf("round %0d", round), 2, set, way, 0, 0);
      expect_kind(set, way, DIR_RETIRED, what);
      expect_register("STATUS", header_value("STATUS_INIT_DONE") |
                      (32'(retired_before + 1) << header_value("STATUS_RETIRED_WAYS_SHIFT")));
      register_write("INT_STATUS", class_bit(2));
      expect_irq(1'b0, "tag cause cleared");

      if (round == 0) begin
        expect_state(requester, lost, ST_M);
      end else begin
        expect_state(requester, cold, ST_E);
        clear_watch(lost);
        agent_op(requester + 1, CMD_STORE, lost);
        settle();
        check(u_monitor.watch_snoops[SNP_RECOVER] == NUM_PORTS, "the lost line was not recovered");
        expect_state(requester + 1, lost, ST_M);
      end
      expect_state(owner, lost, ST_I);
      expect_state(reader, lost, ST_I);
      check(sph_home_recovers(lost) == 1, "lost line not recovered once");

      // A hit in the set is served without recover
      clear_watch(shared);
      agent_op(5, CMD_LOAD, shared);
      check(u_monitor.watch_snoops[SNP_RECOVER] == 0, "a hit in the set recovered");
      expect_log_empty($sformatf("round %0d: at the end", round));
    end
    drain_caches();
  endtask

  // One record and no more, for a protocol error that the test just caused
  static task expect_one_protocol_record(string what, int agent_id, longint line);
    int level;
    int overflow;
    wait_log_level(1, what);
    repeat (20) @(posedge clk);
    log_status(level, overflow);
    check(level == 1 && overflow == 0,
          $sformatf("%s: the log holds %0d records and lost %0d, expected one", what, level, overflow));
    expect_protocol_record(what, agent_id, line);
    expect_log_empty(what);
  endtask

  // Answers on the response link whose home id names no tracker, slot or
  // done-ack entry, at both ends and in the middle of the unused ids. Such an
  // answer has no line, so its record gives line zero.
  static task test_stray_answers_unused_hid();
    int sender = 5;
    int top_hid = (1 << HID_W) - 1;
    int hids[3];
    rin_op_e ops[4] = '{RIN_SNOOP_ACK, RIN_FWD_DONE, RIN_DONE_ACK, RIN_STASH_ACCEPT};
    state_e states[4] = '{ST_I, ST_S, ST_I, ST_I};
    longint line = line_of(68, 1);

    hids = '{int'(NUM_HOME_IDS), (int'(NUM_HOME_IDS) + top_hid) / 2, top_hid};
    expect_log_empty("after link-up");
    expect_register("INT_STATUS", 32'h0);
    u_home_check.stray_agent = sender;
    foreach (hids[h]) begin
      foreach (ops[o]) begin
        string what = $sformatf("%s with home id %0d", ops[o].name(), hids[h]);
        u_monitor.expect_stray(sender, hids[h]);
        send_response_flit(sender, ops[o], hids[h], states[o]);
        expect_one_protocol_record(what, sender, 0);
      end
    end
    wait_link_quiet();
    u_home_check.stray_agent = -1;

    // The slice keeps working, for the sender too
    agent_op(sender, CMD_LOAD, line);
    expect_state(sender, line, ST_E);
    agent_op(6, CMD_STORE, line);
    expect_state(6, line, ST_M);
    expect_state(sender, line, ST_I);
    expect_log_empty("at the end");
  endtask

  // Snoop-data in M or O naming a home id that asked the sender for none
  // must be dropped, so memory sees no write and its copy in the model stays
  // as it was. The record gives the line that the home id holds.
  static task stray_snoop_data(string what, int sender, int hid, state_e state, longint line,
                               longint record_line = 0);
    logic [AXI_DATA_W*BEATS_PER_LINE-1:0] bogus = {16{32'hD15C_A4D5}};
    logic [AXI_DATA_W*BEATS_PER_LINE-1:0] memory_before = u_mem.read_line(line);
    longint model_before = sph_model_mem_version(line);
    int unsigned writes_before = u_mem.writes_accepted;

    u_mem.writes_refused = 1'b1;
    u_home_check.stray_agent = sender;
    u_monitor.expect_stray(sender, hid);
    send_data_packet(sender, DIN_SNOOP_DATA, 0, hid, state, line, bogus);
    expect_one_protocol_record(what, sender, record_line);

    // A write of the packet would be on AXI well within this
    repeat (400) @(posedge clk);
    check(u_mem.writes_accepted == writes_before,
          $sformatf("%s: %0d memory writes after the packet", what, u_mem.writes_accepted - writes_before));
    check(u_mem.read_line(line) == memory_before, $sformatf("%s: memory of line 0x%0h changed", what, line));
    check(sph_model_mem_version(line) == model_before,
          $sformatf("%s: the model's memory of line 0x%0h went from version %0d to %0d", what, line, model_before,
                    sph_model_mem_version(line)));
    u_mem.writes_refused = 1'b0;
    u_home_check.stray_agent = -1;
  endtask

  // A slot that has not run since reset (first form), or the slot that
  // recalled a dirty victim from a full set and ended (second form), gets
  // snoop-data in M and in O
  static task test_stray_snoop_data_idle_slot(bit ended);
    int set = 'h2a7;
    int requester = SET_WAYS % NUM_PORTS;
    int slot_hid = int'(SLOT_HID_BASE + NUM_BI_SLOTS) - 1;
    int sender = 5;
    int slot_snoops_seen = 0;
    longint victim = -1;
    longint version;
    state_e states[2] = '{ST_M, ST_O};

    // Without a victim the packet's line is zero, which is also the line of
    // a home id that never held one
    if (ended) begin
      fill_set_dirty(set, 0);
      wait_quiet();
      clear_snoop_log();
      agent_op(requester, CMD_LOAD, set_line(set, SET_WAYS + 1));
      wait_quiet();
      for (int tag = 1; tag <= SET_WAYS; tag++) begin
        longint line = set_line(set, tag);
        if (!snoop_log.exists(line)) continue;
        foreach (snoop_log[line][i]) begin
          if (hid_is_slot(hid_t'(snoop_log[line][i].hid))) begin
            slot_snoops_seen++;
            victim = line;
            sender = snoop_log[line][i].dst;
            slot_hid = snoop_log[line][i].hid;
            check(snoop_log[line][i].op == SNP_RECALL,
                  $sformatf("dirty victim 0x%0h got %s from its slot", line, snoop_log[line][i].op.name()));
          end
        end
      end
      check(slot_snoops_seen == 1, $sformatf("%0d slot snoops for one victim", slot_snoops_seen));
      expect_state(sender, victim, ST_I);
      version = sph_model_current(victim);
      expect_memory(victim, version);
      check(sph_model_mem_version(victim) == version,
            $sformatf("the model's memory of victim 0x%0h holds version %0d, expected %0d", victim,
                      sph_model_mem_version(victim), version));
      $display("%s: slot %0d recalled victim 0x%0h from agent %0d and wrote version %0d", test_name, slot_hid,
               victim, sender, version);
    end else begin
      victim = 0;
    end

    // After a victim its old owner sends the packets, as if it answered twice
    foreach (states[s]) begin
      // The slot holds no line once it has ended, so the record's line is zero
      stray_snoop_data($sformatf("snoop-data %s to slot %0d, %s", states[s].name(), slot_hid,
                                 ended ? "which has ended" : "which never ran"), sender, slot_hid, states[s], victim);
    end

    // The slice keeps working, and the victim still reads its last version
    wait_link_quiet();
    if (ended) begin
      agent_op((sender + 1) % NUM_PORTS, CMD_LOAD, victim);
      expect_state((sender + 1) % NUM_PORTS, victim, ST_E);
    end
    agent_op(sender, CMD_LOAD, set_line(set, SET_WAYS + 2));
    expect_log_empty("at the end");
    drain_caches();
  endtask

  // Stray snoop-data from a kill target

  // Way k of the set is held in O by an even agent and in S by odd ones, so
  // no sharer of one way owns another
  static function int stray_owner(int k);
    return (2 * k) % NUM_PORTS;
  endfunction

  static function int stray_sharer(int k, int index);
    return (2 * k + 1 + 2 * index) % NUM_PORTS;
  endfunction

  static function logic [AXI_DATA_W*BEATS_PER_LINE-1:0] version_data(longint line, longint version);
    logic [AXI_DATA_W*BEATS_PER_LINE-1:0] data;
    for (int b = 0; b < int'(BEATS_PER_LINE); b++) begin
      data[b*AXI_DATA_W+:AXI_DATA_W] = sph_tb_agent_pkg::pattern_beat(line, version, b);
    end
    return data;
  endfunction

  static function string writes_text(longint line);
    string text = "none";
    if (!line_writes.exists(line)) return text;
    foreach (line_writes[line][i]) begin
      string write = $sformatf("cycle %0d AWID %0d word 0 0x%0h", line_writes[line][i].cycle, line_writes[line][i].id,
                               line_writes[line][i].data[63:0]);
      text = i == 0 ? write : {text, ", ", write};
    end
    return text;
  endfunction

  // "3 cycles after", "1 cycle before" or "with", for a signed distance
  static function string cycles_text(int cycles, string positive, string negative);
    int size = cycles < 0 ? -cycles : cycles;
    if (cycles == 0) return "with";
    return $sformatf("%0d cycle%s %s", size, size == 1 ? "" : "s", cycles > 0 ? positive : negative);
  endfunction

  static task wait_snoop_data(int agent_id, int hid, string what);
    int waited = 0;
    while (!snoop_data_cycle.exists(agent_id * 1024 + hid)) begin
      @(posedge clk);
      waited++;
      if (waited > 2000) $fatal(1, "%s: no %s after %0d cycles", test_name, what, waited);
    end
  endtask

  static task wait_snoop_ack(int agent_id, int hid, string what);
    int waited = 0;
    while (!snoop_ack_cycle.exists(agent_id * 1024 + hid)) begin
      @(posedge clk);
      waited++;
      if (waited > 2000) $fatal(1, "%s: no %s after %0d cycles", test_name, what, waited);
    end
  endtask

  // A miss in a full set takes a slot, which recalls the owner of a victim
  // held in O and kills its sharer (count mode: kill-all to every agent but
  // the owner). A sharer sends snoop-data in M with other data, naming the
  // slot, OWNER_LEAD cycles after the owner's data, and its snoop-ack
  // ACK_GAP cycles after the packet (first beats at the slice). A negative
  // lead puts the owner's data after the packet, and a negative gap puts the
  // snoop-ack ahead of it. A kill target owes no data, so the packet must be
  // dropped with one record giving the victim, the slot must end on the
  // last of the two answers, and the owner's data must reach memory in one
  // write and the fetch that waited behind the slot.
  static task test_stray_kill_target_data(bit count_mode);
    int lead = plusarg_int("OWNER_LEAD", 2);
    int gap = plusarg_int("ACK_GAP", 5);
    int set = count_mode ? 'h5e3 : 'h3a5;
    int sharers = count_mode ? int'(MAX_POINTERS) + 1 : 1;
    int requester = 0;
    snp_op_e kill_op = count_mode ? SNP_KILL_ALL : SNP_KILL;
    logic [AXI_DATA_W*BEATS_PER_LINE-1:0] bogus = {16{32'hBAD0_DA7A}};
    logic [AXI_DATA_W*BEATS_PER_LINE-1:0] owner_data;
    logic [AXI_DATA_W*BEATS_PER_LINE-1:0] memory_line;
    mem_knobs_t memory = mem_default_knobs();
    longint victim = -1;
    longint version;
    longint waiter_version;
    longint ack_cycle;
    longint last_answer;
    int owner_at;
    int packet_at;
    int ack_at;
    int first;
    int way = -1;
    int owner = -1;
    int hid = -1;
    int target;
    int waiter;
    int key;
    int owner_key;
    int kills;
    bit target_killed = 1'b0;
    string what;

    if (count_mode && !sph_cfg_pkg::SF_POINTER_MODE) $fatal(1, "%s needs the large build", test_name);
    // The two packets share the slice's data link, so they must not overlap
    if (lead > -2 && lead < 2) $fatal(1, "%s: OWNER_LEAD %0d out of range", test_name, lead);

    // Every fabric delay one cycle, every partner ready, memory 20 cycles
    u_fabric.configure(fabric_default_knobs());
    memory.fixed = 1'b1;
    memory.fixed_latency = 20;
    u_mem.configure(memory);

    for (int k = 0; k < SET_WAYS; k++) begin
      agent_op(stray_owner(k), CMD_STORE, set_line(set, k + 1));
      for (int s = 0; s < sharers; s++) agent_op(stray_sharer(k, s), CMD_LOAD, set_line(set, k + 1));
      expect_state(stray_owner(k), set_line(set, k + 1), ST_O);
    end
    wait_quiet();
    clear_snoop_log();

    // The slot's recall stays in the fabric, and so do the answers of every
    // agent that can be the first sharer of a victim. The fabric holds no more
    // snoops than the slice has credits for, so the kill-all snoops of count
    // mode are not held.
    u_fabric.hold_op(CH_SNP, int'(SNP_RECALL));
    for (int k = 0; k < SET_WAYS; k++) u_fabric.hold(CH_RSP_IN, stray_sharer(k, 0));
    command(requester, CMD_START_LOAD, set_line(set, SET_WAYS + 1));
    wait_fabric_count(CH_SNP, int'(SNP_RECALL), 1, "recall of the victim's owner");
    foreach (u_fabric.pool[CH_SNP][i]) begin
      if (u_fabric.pool[CH_SNP][i].op == int'(SNP_RECALL)) begin
        owner = u_fabric.pool[CH_SNP][i].dst;
        victim = u_fabric.pool[CH_SNP][i].line;
        hid = int'(u_fabric.pool[CH_SNP][i].snp.hid);
      end
    end
    for (int k = 0; k < SET_WAYS; k++) if (set_line(set, k + 1) == victim) way = k;
    check(hid_is_slot(hid_t'(hid)) && way >= 0 && owner == stray_owner(way),
          $sformatf("recall of line 0x%0h to agent %0d from home id %0d, expected a slot recalling a line of the set from its owner",
                    victim, owner, hid));
    target = stray_sharer(way, 0);

    // Every target answers, and the chosen target's snoop-ack stays in the fabric
    for (int k = 0; k < SET_WAYS; k++) begin
      if (stray_sharer(k, 0) != target) u_fabric.release_hold(CH_RSP_IN, stray_sharer(k, 0));
    end
    wait_pending(CH_RSP_IN, target, -1, int'(RIN_SNOOP_ACK), "snoop-ack of the kill target");
    repeat (60) @(posedge clk);
    key = target * 1024 + hid;
    owner_key = owner * 1024 + hid;
    kills = 0;
    foreach (snoop_log[victim][i]) begin
      if (snoop_log[victim][i].op == kill_op && snoop_log[victim][i].hid == hid) begin
        kills++;
        if (snoop_log[victim][i].dst == target) target_killed = 1'b1;
      end
    end
    check(kills == (count_mode ? NUM_PORTS - 1 : 1) && target_killed,
          $sformatf("victim 0x%0h got %0d %s snoops from slot %0d, expected %0d with one to agent %0d", victim, kills,
                    kill_op.name(), hid, count_mode ? NUM_PORTS - 1 : 1, target));
    get_version(owner, victim, version);
    owner_data = version_data(victim, version);
    what = $sformatf("snoop-data from %s target %0d to slot %0d, %s the owner's data and %s its snoop-ack",
                     kill_op.name(), target, hid, cycles_text(lead, "after", "before"),
                     cycles_text(gap, "before", "after"));
    $display("%s: slot %0d took victim 0x%0h, owner %0d in O at version %0d, %s target %0d", test_name, hid, victim,
             owner, version, kill_op.name(), target);

    // A fetch of the victim waits behind the slot
    waiter = (owner + 2) % NUM_PORTS;
    if (waiter == requester) waiter = (owner + 4) % NUM_PORTS;
    clear_watch(victim);
    command(waiter, CMD_START_LOAD, victim);

    // The owner answers, and its data stays in the fabric
    u_fabric.hold(CH_DAT_IN, owner);
    u_fabric.release_op(CH_SNP, int'(SNP_RECALL));
    wait_pending(CH_DAT_IN, owner, victim, int'(DIN_SNOOP_DATA), "snoop-data of the victim's owner");
    repeat (60) @(posedge clk);
    check(completions_to(waiter) == 0, "the fetch of the victim was served while the slot waited for answers");

    // The owner's data, the stray packet and the snoop-ack, in the order the
    // lead and gap give, counted from first beats at the slice. A packet
    // leaves the fabric at the first edge after it is due, so each is handed
    // over between edges. The monitor counts a snoop-ack at the edge that
    // shows it, so the stray is announced just before its packet goes.
    owner_at = 0;
    packet_at = lead;
    ack_at = lead + gap;
    first = owner_at < packet_at ? owner_at : packet_at;
    if (ack_at < first) first = ack_at;
    owner_at -= first;
    packet_at -= first;
    ack_at -= first;
    u_home_check.stray_agent = target;
    @(posedge clk);
    for (int step = 0; step <= owner_at || step <= packet_at || step <= ack_at; step++) begin
      if (step != 0) @(posedge clk);
      #1;
      if (step == owner_at) u_fabric.release_hold(CH_DAT_IN, owner);
      if (step == packet_at) begin
        u_monitor.expect_stray(target, hid);
        send_data_packet(target, DIN_SNOOP_DATA, 0, hid, ST_M, victim, bogus);
      end
      if (step == ack_at) u_fabric.release_hold(CH_RSP_IN, target);
    end
    wait_snoop_ack(target, hid, "snoop-ack of the kill target");
    wait_snoop_data(owner, hid, "snoop-data of the victim's owner");
    wait_snoop_data(target, hid, "snoop-data of the kill target");
    check(snoop_data_cycle.exists(owner_key) && snoop_data_cycle.exists(key) &&
              snoop_data_cycle[key] - snoop_data_cycle[owner_key] == longint'(lead) &&
              snoop_ack_cycle[key] - snoop_data_cycle[key] == longint'(gap),
          $sformatf("%s: the owner's data, the packet and the snoop-ack reached the slice at cycles %0d, %0d and %0d",
                    what, snoop_data_cycle.exists(owner_key) ? snoop_data_cycle[owner_key] : -1,
                    snoop_data_cycle.exists(key) ? snoop_data_cycle[key] : -1, snoop_ack_cycle[key]));
    $display("%s: %s: owner's data at cycle %0d, packet at %0d, snoop-ack at %0d", test_name, what,
             snoop_data_cycle[owner_key], snoop_data_cycle[key], snoop_ack_cycle[key]);
    ack_cycle = snoop_ack_cycle[key];
    last_answer = ack_cycle > snoop_data_cycle[owner_key] ? ack_cycle : snoop_data_cycle[owner_key];
    expect_one_protocol_record(what, target, victim);
    wait_quiet();
    u_home_check.stray_agent = -1;

    // The owner's data, written once, and fetched after the snoop-ack
    check(line_writes.exists(victim) && line_writes[victim].size() == 1 && line_writes[victim][0].data == owner_data,
          $sformatf("%s: memory writes of victim 0x%0h: %s, expected one with the owner's version %0d", what, victim,
                    writes_text(victim), version));
    memory_line = u_mem.read_line(victim);
    check(memory_line == owner_data,
          $sformatf("%s: memory holds word 0 0x%0h of victim 0x%0h, expected the owner's version %0d", what,
                    memory_line[63:0], victim, version));
    check(completion_cycle.exists(victim * 64 + waiter) && completion_cycle[victim*64+waiter] > last_answer,
          $sformatf("%s: the fetch that waited for the slot completed at cycle %0d, the slot's last answer arrived at %0d",
                    what, completion_cycle.exists(victim * 64 + waiter) ? completion_cycle[victim*64+waiter] : -1,
                    last_answer));
    get_version(waiter, victim, waiter_version);
    check(waiter_version == version,
          $sformatf("%s: the next fetch of victim 0x%0h got version %0d, expected the owner's %0d", what, victim,
                    waiter_version, version));
    expect_state(waiter, victim, ST_E);
    expect_state(owner, victim, ST_I);
    expect_state(target, victim, ST_I);
    expect_log_empty("at the end");
    drain_caches();
  endtask

  // The same with nothing held but the kill target's snoop-ack: the slot's
  // recall and kill go out at once and the owner answers in its own time.
  // Once the kill target's snoop-ack has come to the fabric, the packet
  // follows and the snoop-ack is let go ACK_GAP cycles after it.
  static task test_stray_kill_target_data_unheld();
    int gap = plusarg_int("ACK_GAP", 5);
    int set = 'h3a6;
    int requester = 0;
    logic [AXI_DATA_W*BEATS_PER_LINE-1:0] bogus = {16{32'hBAD0_DA7A}};
    logic [AXI_DATA_W*BEATS_PER_LINE-1:0] owner_data;
    logic [AXI_DATA_W*BEATS_PER_LINE-1:0] memory_line;
    mem_knobs_t memory = mem_default_knobs();
    longint victim = -1;
    longint version;
    longint waiter_version;
    longint kill_cycle;
    longint last_answer;
    int way = -1;
    int hid;
    int owner;
    int target;
    int waiter;
    int key;
    int owner_key;
    int waited = 0;
    string what;

    if (gap < 0) $fatal(1, "%s: ACK_GAP %0d out of range", test_name, gap);

    // Every fabric delay one cycle, every partner ready, memory 20 cycles
    u_fabric.configure(fabric_default_knobs());
    memory.fixed = 1'b1;
    memory.fixed_latency = 20;
    u_mem.configure(memory);

    for (int k = 0; k < SET_WAYS; k++) begin
      agent_op(stray_owner(k), CMD_STORE, set_line(set, k + 1));
      agent_op(stray_sharer(k, 0), CMD_LOAD, set_line(set, k + 1));
      expect_state(stray_owner(k), set_line(set, k + 1), ST_O);
    end
    wait_quiet();

    // The answers of every agent that can be the victim's sharer stay in the fabric
    for (int k = 0; k < SET_WAYS; k++) u_fabric.hold(CH_RSP_IN, stray_sharer(k, 0));
    command(requester, CMD_START_LOAD, set_line(set, SET_WAYS + 1));
    forever begin
      @(posedge clk);
      if (snp_valid && snp_flit.op == SNP_KILL && hid_is_slot(snp_flit.hid)) break;
      waited++;
      if (waited > 4000) $fatal(1, "%s: no kill from a slot after %0d cycles", test_name, waited);
    end
    kill_cycle = cycle;
    target = int'(snp_flit.dst);
    victim = longint'(snp_flit.line);
    hid = int'(snp_flit.hid);
    #1;
    u_monitor.expect_stray(target, hid);
    u_home_check.stray_agent = target;

    for (int k = 0; k < SET_WAYS; k++) if (set_line(set, k + 1) == victim) way = k;
    check(way >= 0 && target == stray_sharer(way, 0),
          $sformatf("slot %0d killed agent %0d on line 0x%0h, expected the sharer of a line of the set", hid, target,
                    victim));
    owner = stray_owner(way);
    version = sph_model_current(victim);
    owner_data = version_data(victim, version);
    key = target * 1024 + hid;
    owner_key = owner * 1024 + hid;
    for (int k = 0; k < SET_WAYS; k++) begin
      if (stray_sharer(k, 0) != target) u_fabric.release_hold(CH_RSP_IN, stray_sharer(k, 0));
    end

    // A fetch of the victim waits behind the slot
    waiter = (owner + 2) % NUM_PORTS;
    if (waiter == requester) waiter = (owner + 4) % NUM_PORTS;
    command(waiter, CMD_START_LOAD, victim);
    what = $sformatf("snoop-data from kill target %0d to slot %0d, %s its snoop-ack, owner %0d answering unheld",
                     target, hid, cycles_text(gap, "before", "after"), owner);

    // The packet, and the snoop-ack gap cycles after it
    wait_pending(CH_RSP_IN, target, -1, int'(RIN_SNOOP_ACK), "snoop-ack of the kill target");
    @(posedge clk);
    #1;
    send_data_packet(target, DIN_SNOOP_DATA, 0, hid, ST_M, victim, bogus);
    repeat (gap) @(posedge clk);
    #1;
    u_fabric.release_hold(CH_RSP_IN, target);
    wait_snoop_ack(target, hid, "snoop-ack of the kill target");
    wait_snoop_data(target, hid, "snoop-data of the kill target");
    wait_snoop_data(owner, hid, "snoop-data of the victim's owner");
    $display("%s: %s: kill sent at cycle %0d, owner's data at %0d, packet at %0d, snoop-ack at %0d", test_name, what,
             kill_cycle, snoop_data_cycle[owner_key], snoop_data_cycle[key], snoop_ack_cycle[key]);
    check(snoop_ack_cycle[key] - snoop_data_cycle[key] == longint'(gap),
          $sformatf("%s: the kill left at cycle %0d, the packet and the snoop-ack reached the slice at cycles %0d and %0d",
                    what, kill_cycle, snoop_data_cycle[key], snoop_ack_cycle[key]));
    last_answer = snoop_ack_cycle[key] > snoop_data_cycle[owner_key] ? snoop_ack_cycle[key] :
        snoop_data_cycle[owner_key];
    expect_one_protocol_record(what, target, victim);
    wait_quiet();
    u_home_check.stray_agent = -1;

    // The owner's data, written once, and fetched after the slot's last answer
    check(line_writes.exists(victim) && line_writes[victim].size() == 1 && line_writes[victim][0].data == owner_data,
          $sformatf("%s: memory writes of victim 0x%0h: %s, expected one with the owner's version %0d", what, victim,
                    writes_text(victim), version));
    memory_line = u_mem.read_line(victim);
    check(memory_line == owner_data,
          $sformatf("%s: memory holds word 0 0x%0h of victim 0x%0h, expected the owner's version %0d", what,
                    memory_line[63:0], victim, version));
    check(completion_cycle.exists(victim * 64 + waiter) && completion_cycle[victim*64+waiter] > last_answer,
          $sformatf("%s: the fetch that waited for the slot completed at cycle %0d, the slot's last answer arrived at %0d",
                    what, completion_cycle.exists(victim * 64 + waiter) ? completion_cycle[victim*64+waiter] : -1,
                    last_answer));
    get_version(waiter, victim, waiter_version);
    check(waiter_version == version,
          $sformatf("%s: the next fetch of victim 0x%0h got version %0d, expected the owner's %0d", what, victim,
                    waiter_version, version));
    expect_state(waiter, victim, ST_E);
    expect_state(owner, victim, ST_I);
    expect_state(target, victim, ST_I);
    expect_log_empty("at the end");
    drain_caches();
  endtask

  // A miss in a full set takes a slot, which recalls the owner of a victim
  // held in O and kills its sharer. The owner evicts the victim while the
  // recall waits in the fabric, so its flush goes to memory through an entry
  // of its own and it answers the recall with snoop-ack I. It also sends
  // snoop-data M carrying an older version of the line, naming the slot,
  // ACK_GAP cycles before that snoop-ack (first beats at the slice; a
  // negative gap puts the packet after it). The sharer's snoop-ack follows
  // 300 cycles later. With +SHARER_FIRST=1 the sharer answers before the owner
  // instead, so the owner's snoop-ack ends the slot while the packet is still
  // on its way in. An agent whose eviction the slot absorbed owes no data, so
  // the packet is dropped with one record, with the victim's line, whatever
  // its timing. The slot ends on its last answer, and memory gets the flushed
  // data in one write, which the fetch that waited behind the slot returns.
  static task test_stray_recall_target_data();
    int gap = plusarg_int("ACK_GAP", 2);
    bit sharer_first = plusarg_int("SHARER_FIRST", 0) != 0;
    int set = 'h3b6;
    int requester = 0;
    logic [AXI_DATA_W*BEATS_PER_LINE-1:0] older;
    logic [AXI_DATA_W*BEATS_PER_LINE-1:0] flushed;
    logic [AXI_DATA_W*BEATS_PER_LINE-1:0] memory_line;
    mem_knobs_t memory = mem_default_knobs();
    longint victim = -1;
    longint version;
    longint waiter_version;
    longint sharer_ack;
    longint last_answer;
    int way = -1;
    int owner = -1;
    int hid = -1;
    int sharer;
    int waiter;
    int key;
    string what;

    // Every fabric delay one cycle, every partner ready, memory 20 cycles
    u_fabric.configure(fabric_default_knobs());
    memory.fixed = 1'b1;
    memory.fixed_latency = 20;
    u_mem.configure(memory);

    // Two stores give each owner a version that memory never held
    for (int k = 0; k < SET_WAYS; k++) begin
      agent_op(stray_owner(k), CMD_STORE, set_line(set, k + 1));
      agent_op(stray_owner(k), CMD_STORE, set_line(set, k + 1));
      agent_op(stray_sharer(k, 0), CMD_LOAD, set_line(set, k + 1));
      expect_state(stray_owner(k), set_line(set, k + 1), ST_O);
    end
    wait_quiet();
    clear_snoop_log();

    // The recall and every sharer's answer stay in the fabric
    u_fabric.hold_op(CH_SNP, int'(SNP_RECALL));
    for (int k = 0; k < SET_WAYS; k++) u_fabric.hold(CH_RSP_IN, stray_sharer(k, 0));
    command(requester, CMD_START_LOAD, set_line(set, SET_WAYS + 1));
    wait_fabric_count(CH_SNP, int'(SNP_RECALL), 1, "recall of the victim's owner");
    foreach (u_fabric.pool[CH_SNP][i]) begin
      if (u_fabric.pool[CH_SNP][i].op == int'(SNP_RECALL)) begin
        owner = u_fabric.pool[CH_SNP][i].dst;
        victim = u_fabric.pool[CH_SNP][i].line;
        hid = int'(u_fabric.pool[CH_SNP][i].snp.hid);
      end
    end
    for (int k = 0; k < SET_WAYS; k++) if (set_line(set, k + 1) == victim) way = k;
    check(hid_is_slot(hid_t'(hid)) && way >= 0 && owner == stray_owner(way),
          $sformatf("recall of line 0x%0h to agent %0d from home id %0d, expected a slot recalling a line of the set from its owner",
                    victim, owner, hid));
    sharer = stray_sharer(way, 0);
    for (int k = 0; k < SET_WAYS; k++) begin
      if (stray_sharer(k, 0) != sharer) u_fabric.release_hold(CH_RSP_IN, stray_sharer(k, 0));
    end
    wait_pending(CH_RSP_IN, sharer, -1, int'(RIN_SNOOP_ACK), "snoop-ack of the kill target");
    get_version(owner, victim, version);
    flushed = version_data(victim, version);
    older = version_data(victim, version - 1);
    what = $sformatf("snoop-data from recall target %0d to slot %0d, %0d cycles before its snoop-ack", owner, hid,
                     gap);
    $display("%s: slot %0d took victim 0x%0h, owner %0d in O at version %0d, sharer %0d", test_name, hid, victim,
             owner, version, sharer);
    if (sharer_first) begin
      u_fabric.release_hold(CH_RSP_IN, sharer);
      wait_snoop_ack(sharer, hid, "snoop-ack of the kill target");
      sharer_ack = snoop_ack_cycle[sharer*1024+hid];
    end

    // A fetch of the victim waits behind the slot
    waiter = (owner + 2) % NUM_PORTS;
    if (waiter == requester) waiter = (owner + 4) % NUM_PORTS;
    clear_watch(victim);
    command(waiter, CMD_START_LOAD, victim);

    // The owner evicts, and then answers the recall with snoop-ack I, which
    // stays in the fabric
    agent_op(owner, CMD_EVICT, victim);
    repeat (60) @(posedge clk);
    u_fabric.hold(CH_RSP_IN, owner);
    u_fabric.release_op(CH_SNP, int'(SNP_RECALL));
    wait_pending(CH_RSP_IN, owner, -1, int'(RIN_SNOOP_ACK), "snoop-ack of the recalled owner");
    repeat (60) @(posedge clk);

    // The packet and the snoop-ack, each handed over between edges
    u_monitor.expect_stray(owner, hid);
    u_home_check.stray_agent = owner;
    @(posedge clk);
    #1;
    if (gap >= 0) begin
      send_data_packet(owner, DIN_SNOOP_DATA, 0, hid, ST_M, victim, older);
      repeat (gap) @(posedge clk);
      #1;
      u_fabric.release_hold(CH_RSP_IN, owner);
    end else begin
      u_fabric.release_hold(CH_RSP_IN, owner);
      repeat (-gap) @(posedge clk);
      #1;
      send_data_packet(owner, DIN_SNOOP_DATA, 0, hid, ST_M, victim, older);
    end
    wait_snoop_ack(owner, hid, "snoop-ack of the recalled owner");
    wait_snoop_data(owner, hid, "snoop-data of the recalled owner");
    key = owner * 1024 + hid;
    check(snoop_ack_cycle[key] - snoop_data_cycle[key] == longint'(gap),
          $sformatf("%s: the packet and the snoop-ack reached the slice at cycles %0d and %0d", what,
                    snoop_data_cycle[key], snoop_ack_cycle[key]));
    expect_one_protocol_record(what, owner, victim);

    // The slot ends on the last answer, the sharer's snoop-ack unless it came first
    if (sharer_first) begin
      last_answer = snoop_ack_cycle[key];
    end else begin
      repeat (300) @(posedge clk);
      check(completions_to(waiter) == 0, $sformatf("%s: the fetch of the victim was served before the slot ended",
                                                   what));
      sharer_ack = cycle;
      last_answer = sharer_ack;
      u_fabric.release_hold(CH_RSP_IN, sharer);
    end
    wait_quiet();
    u_home_check.stray_agent = -1;

    check(line_writes.exists(victim) && line_writes[victim].size() == 1 && line_writes[victim][0].data == flushed,
          $sformatf("%s: memory writes of victim 0x%0h: %s, expected one with the flushed version %0d", what, victim,
                    writes_text(victim), version));
    memory_line = u_mem.read_line(victim);
    check(memory_line == flushed,
          $sformatf("%s: memory holds word 0 0x%0h of victim 0x%0h, expected the flushed version %0d", what,
                    memory_line[63:0], victim, version));
    check(completion_cycle.exists(victim * 64 + waiter) && completion_cycle[victim*64+waiter] > last_answer,
          $sformatf("%s: the fetch that waited for the slot completed at cycle %0d, the last answer came at %0d",
                    what, completion_cycle.exists(victim * 64 + waiter) ? completion_cycle[victim*64+waiter] : -1,
                    last_answer));
    get_version(waiter, victim, waiter_version);
    check(waiter_version == version,
          $sformatf("%s: the next fetch of victim 0x%0h got version %0d, expected the flushed %0d", what, victim,
                    waiter_version, version));
    expect_state(waiter, victim, ST_E);
    expect_state(owner, victim, ST_I);
    expect_state(sharer, victim, ST_I);
    expect_log_empty("at the end");
    drain_caches();
  endtask

  // Stray snoop-data naming home ids that hold no line

  // Snoop-data at an idle slice naming every done-ack entry and every unused
  // home id. None of them holds a line, so every record gives line zero.
  static task test_stray_snoop_data_free_hids();
    int sender = 5;
    longint line = set_line('h3c5, 7);

    expect_log_empty("after link-up");
    expect_register("INT_STATUS", 32'h0);
    for (int hid = int'(DONE_ACK_HID_BASE); hid < (1 << HID_W); hid++) begin
      stray_snoop_data($sformatf("snoop-data M naming %s %0d", hid_is_done_ack(hid_t'(hid)) ? "free done-ack entry" :
                                 "unused home id", hid), sender, hid, ST_M, line);
    end
    wait_link_quiet();

    // The slice keeps working, for the sender too
    agent_op(sender, CMD_LOAD, line);
    expect_state(sender, line, ST_E);
    expect_log_empty("at the end");
  endtask

  // A fill names a done-ack entry and its requester keeps the done-ack back,
  // so the entry holds the fill's line. Snoop-data naming that entry gives a
  // record with the entry's line, not the flit's.
  static task test_stray_snoop_data_done_ack_entry();
    int sender = 5;
    int requester = 2;
    longint line = set_line('h3c5, 7);
    longint held = set_line('h2b4, 3);
    int hid = -1;

    expect_log_empty("after link-up");
    u_fabric.hold(CH_RSP_IN, requester);
    command(requester, CMD_START_LOAD, held);
    wait_pending(CH_RSP_IN, requester, -1, int'(RIN_DONE_ACK), "done-ack of the fill");
    foreach (u_fabric.pool[CH_RSP_IN][i]) begin
      if (u_fabric.pool[CH_RSP_IN][i].src == requester && u_fabric.pool[CH_RSP_IN][i].op == int'(RIN_DONE_ACK)) begin
        hid = int'(u_fabric.pool[CH_RSP_IN][i].rsp_in.hid);
      end
    end
    check(hid_is_done_ack(hid_t'(hid)), $sformatf("the fill of line 0x%0h named home id %0d, no done-ack entry", held,
                                                  hid));

    // The tracker hands the line to the entry once its write is in and the fill has left
    repeat (100) @(posedge clk);
    stray_snoop_data($sformatf("snoop-data M naming done-ack entry %0d, which holds line 0x%0h", hid, held), sender,
                     hid, ST_M, line, held);
    u_fabric.release_hold(CH_RSP_IN, requester);
    wait_agent(requester);
    wait_link_quiet();
    expect_state(requester, held, ST_E);

    // The entry has let the line go
    agent_op(sender, CMD_LOAD, held);
    expect_state(sender, held, ST_S);
    expect_state(requester, held, ST_S);
    expect_log_empty("at the end");
  endtask

  // Every kind of answer at an idle slice naming each done-ack entry and
  // each unused home id. None of them holds a line, so every record gives
  // line zero and set zero.
  static task test_stray_answers_free_hids();
    int sender = 5;
    rin_op_e ops[4] = '{RIN_SNOOP_ACK, RIN_FWD_DONE, RIN_DONE_ACK, RIN_STASH_ACCEPT};
    state_e states[4] = '{ST_I, ST_S, ST_I, ST_I};
    longint line = set_line('h3c6, 5);

    expect_log_empty("after link-up");
    expect_register("INT_STATUS", 32'h0);
    u_home_check.stray_agent = sender;
    for (int hid = int'(DONE_ACK_HID_BASE); hid < (1 << HID_W); hid++) begin
      foreach (ops[o]) begin
        string what = $sformatf("%s naming %s %0d", ops[o].name(), hid_is_done_ack(hid_t'(hid)) ?
                                "free done-ack entry" : "unused home id", hid);
        u_monitor.expect_stray(sender, hid);
        send_response_flit(sender, ops[o], hid, states[o]);
        expect_one_protocol_record(what, sender, 0);
      end
    end
    wait_link_quiet();
    u_home_check.stray_agent = -1;

    // The slice keeps working, for the sender too
    agent_op(sender, CMD_LOAD, line);
    expect_state(sender, line, ST_E);
    expect_log_empty("at the end");
  endtask

  // Snoop-data (carrying a line of another set) and every kind of answer
  // naming one done-ack entry, from an agent that owes it nothing
  static task stray_round_to_entry(string holder, int sender, int hid, longint flit_line, longint record_line);
    rin_op_e ops[4] = '{RIN_SNOOP_ACK, RIN_FWD_DONE, RIN_DONE_ACK, RIN_STASH_ACCEPT};
    state_e states[4] = '{ST_I, ST_S, ST_I, ST_I};
    stray_snoop_data($sformatf("snoop-data M naming done-ack entry %0d, %s", hid, holder), sender, hid, ST_M,
                     flit_line, record_line);
    u_home_check.stray_agent = sender;
    foreach (ops[o]) begin
      u_monitor.expect_stray(sender, hid);
      send_response_flit(sender, ops[o], hid, states[o]);
      expect_one_protocol_record($sformatf("%s naming done-ack entry %0d, %s", ops[o].name(), hid, holder), sender,
                                 record_line);
    end
    u_home_check.stray_agent = -1;
  endtask

  // Every done-ack entry holds a line while its requester keeps the done-ack
  // back, and each gets stray answers, whose records give the entry's line.
  // Once the done-acks are in, every entry is free and the same answers give
  // line zero.
  static task test_stray_answers_every_done_ack_entry();
    int sender = NUM_PORTS - 1;
    longint flit_line = set_line('h3c7, 9);
    longint held[int];

    expect_log_empty("after link-up");
    for (int k = 0; k < DONE_ACKS; k++) u_fabric.hold(CH_RSP_IN, k);
    for (int k = 0; k < DONE_ACKS; k++) begin
      longint line = line_of(195, k + 1);
      int hid = -1;
      agent_op(k, CMD_LOAD, line);
      wait_pending(CH_RSP_IN, k, -1, int'(RIN_DONE_ACK), "done-ack of the fill");
      foreach (u_fabric.pool[CH_RSP_IN][i]) begin
        if (u_fabric.pool[CH_RSP_IN][i].src == k && u_fabric.pool[CH_RSP_IN][i].op == int'(RIN_DONE_ACK)) begin
          hid = int'(u_fabric.pool[CH_RSP_IN][i].rsp_in.hid);
        end
      end
      check(hid_is_done_ack(hid_t'(hid)) && !held.exists(hid),
            $sformatf("fill %0d of line 0x%0h named home id %0d, expected a done-ack entry not yet named", k, line,
                      hid));
      held[hid] = line;
    end

    // The tracker hands each line to its entry once its write is in and the fill has left
    repeat (100) @(posedge clk);
    foreach (held[hid]) begin
      stray_round_to_entry($sformatf("which holds line 0x%0h", held[hid]), sender, hid, flit_line, held[hid]);
    end

    // The entries let their lines go
    for (int k = 0; k < DONE_ACKS; k++) u_fabric.release_hold(CH_RSP_IN, k);
    wait_quiet();
    foreach (held[hid]) stray_round_to_entry("which is free again", sender, hid, held[hid], 0);
    wait_link_quiet();
    for (int k = 0; k < DONE_ACKS; k++) expect_state(k, line_of(195, k + 1), ST_E);
    agent_op(sender, CMD_LOAD, line_of(195, 1));
    expect_state(sender, line_of(195, 1), ST_S);
    expect_log_empty("at the end");
    drain_caches();
  endtask

endclass

// Test selection
`SPH_TB_TEST("regs_reset_access", ErrorTests::test_regs_reset_access())
`SPH_TB_TEST("sf_error_recovery", ErrorTests::test_sf_error_recovery())
`SPH_TB_TEST("recover_pending_writer", ErrorTests::test_recover_pending_writer())
`SPH_TB_TEST("recover_dirty_to_memory", ErrorTests::test_recover_dirty_to_memory())
`SPH_TB_TEST("error_log_overflow", ErrorTests::test_error_log_overflow())
`SPH_TB_TEST("axi_error_responses", ErrorTests::test_axi_error_responses())
`SPH_TB_TEST("protocol_errors", ErrorTests::test_protocol_errors())
`SPH_TB_TEST("reset_mid_traffic_apb", ErrorTests::test_reset_mid_traffic_apb())
`SPH_TB_TEST("recover_crosses_eviction", ErrorTests::test_recover_crosses_eviction())
`SPH_TB_TEST("latency_no_spec_read", ErrorTests::test_latency_no_spec_read())
`SPH_TB_TEST("protocol_errors_data_link", ErrorTests::test_protocol_errors_data_link())
`SPH_TB_TEST("reset_clears_sf_errors", ErrorTests::test_reset_clears_sf_errors())
`SPH_TB_TEST("sf_single_error_directory", ErrorTests::test_sf_single_error_directory())
`SPH_TB_TEST("tag_error_found_by_miss", ErrorTests::test_tag_error_found_by_miss())
`SPH_TB_TEST("stray_answers_unused_hid", ErrorTests::test_stray_answers_unused_hid())
`SPH_TB_TEST("stray_snoop_data_ended_slot", ErrorTests::test_stray_snoop_data_idle_slot(1'b1))
`SPH_TB_TEST("stray_snoop_data_unused_slot", ErrorTests::test_stray_snoop_data_idle_slot(1'b0))
`SPH_TB_TEST("stray_kill_data_slot", ErrorTests::test_stray_kill_target_data(1'b0))
`SPH_TB_TEST("stray_kill_all_data_slot", ErrorTests::test_stray_kill_target_data(1'b1))
`SPH_TB_TEST("stray_kill_data_slot_unheld", ErrorTests::test_stray_kill_target_data_unheld())
`SPH_TB_TEST("stray_recall_data_slot", ErrorTests::test_stray_recall_target_data())
`SPH_TB_TEST("stray_snoop_data_free_hids", ErrorTests::test_stray_snoop_data_free_hids())
`SPH_TB_TEST("stray_snoop_data_done_ack_entry", ErrorTests::test_stray_snoop_data_done_ack_entry())
`SPH_TB_TEST("stray_answers_free_hids", ErrorTests::test_stray_answers_free_hids())
`SPH_TB_TEST("stray_answers_every_done_ack_entry", ErrorTests::test_stray_answers_every_done_ack_entry())
