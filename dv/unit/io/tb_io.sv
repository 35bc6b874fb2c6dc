// I/O bridge against an AXI master and a stub of the home side
module tb_io;

  import sph_cfg_pkg::*;
  import sph_pkg::*;

  localparam longint MAX_CYCLES = 2_000_000;
  localparam int unsigned DRAIN_LIMIT = 40_000;
  localparam int unsigned NUM_IDS = 1 << IO_ID_W;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned BUS_BYTES = AXI_STRB_W;
  localparam int unsigned POOL_MAX = 16;
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef logic [BEATS_PER_LINE*DATA_W-1:0] line_data_t;
  typedef logic [LINE_BYTES-1:0] line_mask_t;

  // One AXI access and everything the checks learn about it
  class io_access;
    int serial;
    bit write;
    logic [IO_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    bit w_leads;
    bit supported;
    line_addr_t line;
    data_t wdata[$];
    logic [AXI_STRB_W-1:0] wstrb[$];
    line_data_t wline;
    line_mask_t wmask;
    bit accepted;
    longint accepted_at;
    int w_sent;
    bit w_done;
    bit issued;
    bit home_done;
    bit rline_valid;
    line_data_t rline;
    int r_beats;
    bit waited_line;
    bit waited_id;
    io_awuser_t user;
    bit enable_at_aw;
    bit stash;
    bit stash_error;
  endclass

  // Home stub jobs
  typedef struct {
    int     txn;
    int     beat;
    longint due;
  } read_job_t;

  typedef struct {
    int     txn;
    bit     merged;
    longint due;
  } write_job_t;

  logic clk;
  logic rst_n;
  logic link_up;
  longint cycle;
  int errors;

  // AXI slave port
  logic [IO_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  io_awuser_t awuser;
  logic stash_enable;
  logic awvalid;
  logic awready;
  data_t wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [IO_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [IO_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [IO_ID_W-1:0] rid;
  data_t rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  // Home side
  logic req_valid;
  logic req_ready;
  trk_req_t req;
  logic rd_valid;
  logic [IO_TXN_W-1:0] rd_txn;
  logic rd_beat;
  data_t rd_data;
  logic done_valid;
  txn_t done_txn;
  logic [IO_TXN_W-1:0] line_txn;
  io_line_t line_out;
  logic err_valid;
  err_event_t err;

  sph_io_bridge u_bridge (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .link_up_i      (link_up),
      .s_axi_awid_i   (awid),
      .s_axi_awaddr_i (awaddr),
      .s_axi_awlen_i  (awlen),
      .s_axi_awsize_i (awsize),
      .s_axi_awburst_i(awburst),
      .s_axi_awuser_i (awuser),
      .s_axi_awvalid_i(awvalid),
      .s_axi_awready_o(awready),
      .s_axi_wdata_i  (wdata),
      .s_axi_wstrb_i  (wstrb),
      .s_axi_wlast_i  (wlast),
      .s_axi_wvalid_i (wvalid),
      .s_axi_wready_o (wready),
      .s_axi_bid_o    (bid),
      .s_axi_bresp_o  (bresp),
      .s_axi_bvalid_o (bvalid),
      .s_axi_bready_i (bready),
      .s_axi_arid_i   (arid),
      .s_axi_araddr_i (araddr),
      .s_axi_arlen_i  (arlen),
      .s_axi_arsize_i (arsize),
      .s_axi_arburst_i(arburst),
      .s_axi_arvalid_i(arvalid),
      .s_axi_arready_o(arready),
      .s_axi_rid_o    (rid),
      .s_axi_rdata_o  (rdata),
      .s_axi_rresp_o  (rresp),
      .s_axi_rlast_o  (rlast),
      .s_axi_rvalid_o (rvalid),
      .s_axi_rready_i (rready),
      .stash_enable_i (stash_enable),
      .req_valid_o    (req_valid),
      .req_ready_i    (req_ready),
      .req_o          (req),
      .rd_valid_i     (rd_valid),
      .rd_txn_i       (rd_txn),
      .rd_beat_i      (rd_beat),
      .rd_data_i      (rd_data),
      .done_valid_i   (done_valid),
      .done_txn_i     (done_txn),
      .line_txn_i     (line_txn),
      .line_o         (line_out),
      .err_valid_o    (err_valid),
      .err_o          (err)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Knobs, set by the phases
  int r_ready_pct = 100;
  int b_ready_pct = 100;
  int req_ready_pct = 100;
  int valid_pct = 100;
  int home_delay_max = 4;
  int pool_size = 4;
  int id_count = 4;
  int id_base = 0;
  int stash_pct = 0;
  int enable_flip_pct = 0;

  line_addr_t line_pool[POOL_MAX];

  // Master queues
  io_access aw_pending[$];
  io_access w_pending[$];
  io_access ar_pending[$];

  // Expectations
  io_access r_expect[NUM_IDS][$];
  io_access b_expect[NUM_IDS][$];
  io_access line_pending[line_addr_t][$];
  bit line_busy[line_addr_t];
  io_access write_order[NUM_IDS][$];
  io_access refused_pending[$];
  int outstanding;
  int serial;

  // Home stub
  io_access txn_map[IO_TXNS];
  read_job_t read_jobs[$];
  write_job_t write_jobs[$];
  line_data_t memory[line_addr_t];
  bit req_held;
  trk_req_t req_last;
  bit offer_first;

  // Coverage of the stimulus
  int reads_supported;
  int reads_refused;
  int writes_supported;
  int writes_refused;
  int full_writes;
  int narrow_beats;
  int multi_beat;
  int line_waits;
  int id_write_waits;
  int read_reorders;
  int r_stalls;
  int b_stalls;
  int req_stalls;
  int early_offers;
  int mid_traffic_resets;
  int stashes;
  int stash_hints_disabled;
  int stash_out_of_range;
  int stash_hints_refused;
  int enable_cleared_after_aw;
  int enable_set_after_aw;

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  // AXI geometry, worked out byte by byte
  function automatic longint beat_address(io_access access, int beat);
    longint bytes;
    longint aligned;
    bytes   = longint'(1) << access.size;
    aligned = (longint'(access.addr) / bytes) * bytes;
    if (beat == 0 || access.burst != BURST_INCR) begin
      return longint'(access.addr);
    end
    return aligned + longint'(beat) * bytes;
  endfunction

  function automatic longint beat_end(io_access access, int beat);
    longint bytes;
    bytes = longint'(1) << access.size;
    return (beat_address(access, beat) / bytes) * bytes + bytes - 1;
  endfunction

  function automatic bit classify(io_access access);
    longint line_start;
    if (access.size > 3'd5) begin
      return 1'b0;
    end
    if (access.len != 0 && access.burst != BURST_INCR) begin
      return 1'b0;
    end
    line_start = (longint'(access.addr) / LINE_BYTES) * LINE_BYTES;
    for (int beat = 0; beat <= int'(access.len); beat++) begin
      for (longint b = beat_address(access, beat); b <= beat_end(access, beat); b++) begin
        if (b < line_start || b >= line_start + LINE_BYTES) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic logic [AXI_STRB_W-1:0] lanes_of(io_access access, int beat);
    logic [AXI_STRB_W-1:0] lanes;
    lanes = '0;
    if (access.size <= 3'd5) begin
      for (longint b = beat_address(access, beat); b <= beat_end(access, beat); b++) begin
        lanes[b%BUS_BYTES] = 1'b1;
      end
    end
    return lanes;
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int i = 0; i < $bits(line_data_t) / 32; i++) begin
      value[32*i+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic data_t random_data();
    data_t value;
    for (int i = 0; i < DATA_W / 32; i++) begin
      value[32*i+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic line_data_t memory_line(line_addr_t line);
    if (!memory.exists(line)) begin
      memory[line] = random_line();
    end
    return memory[line];
  endfunction

  // Strobe modes: 0 all lanes of the beat, 1 random lanes, 2 none
  function automatic io_access build_access(bit write, int id, line_addr_t line, int offset,
                                            int len, int size, logic [1:0] burst, int strobe_mode);
    io_access access;
    logic [AXI_STRB_W-1:0] lanes;
    logic [AXI_STRB_W-1:0] strobe;
    data_t data;
    access = new;
    access.serial = serial++;
    access.write = write;
    access.id = IO_ID_W'(id);
    access.line = line;
    access.addr = {line, 6'(offset)};
    access.len = 8'(len);
    access.size = 3'(size);
    access.burst = burst;
    access.supported = classify(access);
    access.w_leads = $urandom_range(1) == 1;
    access.wline = '0;
    access.wmask = '0;
    access.user = '0;
    if (write) begin
      for (int beat = 0; beat <= len; beat++) begin
        lanes = lanes_of(access, beat);
        data  = random_data();
        case (strobe_mode)
          0: strobe = lanes;
          1: strobe = lanes & AXI_STRB_W'({$urandom, $urandom});
          default: strobe = '0;
        endcase
        access.wdata.push_back(data);
        access.wstrb.push_back(strobe);
        if (access.supported) begin
          for (longint b = beat_address(access, beat); b <= beat_end(access, beat); b++) begin
            if (strobe[b%BUS_BYTES]) begin
              access.wmask[b%LINE_BYTES] = 1'b1;
              access.wline[8*(b%LINE_BYTES)+:8] = data[8*(b%BUS_BYTES)+:8];
            end
          end
        end
      end
    end
    return access;
  endfunction

  function automatic int random_strobe_mode();
    int pick;
    pick = $urandom_range(99);
    return (pick < 70) ? 0 : (pick < 95) ? 1 : 2;
  endfunction

  function automatic io_access random_access(bit write);
    line_addr_t line;
    int id;
    int kind;
    int size;
    int bytes;
    int offset;
    int len;
    int beats;
    int room;
    logic [1:0] burst;
    line = line_pool[$urandom_range(pool_size-1)];
    id = id_base + $urandom_range(id_count - 1);
    kind = $urandom_range(99);
    burst = BURST_INCR;
    if (kind < 30) begin
      size = $urandom_range(5);
      offset = $urandom_range(63);
      len = 0;
      burst = 2'($urandom_range(3));
    end else if (kind < 55) begin
      size   = $urandom_range(5);
      bytes  = 1 << size;
      offset = ($urandom_range(63) / bytes) * bytes;
      room   = (LINE_BYTES - offset) / bytes;
      if (room < 2) begin
        offset = 0;
        room   = LINE_BYTES / bytes;
      end
      beats = 2 + $urandom_range(room - 2);
      len   = beats - 1;
      if ($urandom_range(3) == 0) begin
        offset = offset + $urandom_range(bytes - 1);
      end
    end else if (kind < 65) begin
      size = 5;
      offset = 0;
      len = 1;
      return build_access(write, id, line, offset, len, size, BURST_INCR, 0);
    end else if (kind < 85) begin
      case ($urandom_range(
          3
      ))
        0: begin
          size = $urandom_range(5);
          bytes = 1 << size;
          offset = $urandom_range(63);
          len = (LINE_BYTES - (offset / bytes) * bytes) / bytes + $urandom_range(3);
        end
        1: begin
          size = 6 + $urandom_range(1);
          offset = $urandom_range(63);
          len = $urandom_range(2);
        end
        2: begin
          size = $urandom_range(3);
          offset = 0;
          len = 1 + $urandom_range(2);
          burst = ($urandom_range(1) == 0) ? BURST_FIXED : BURST_WRAP;
        end
        default: begin
          size = 5;
          offset = 32 + $urandom_range(31);
          len = 1;
        end
      endcase
    end else begin
      size = $urandom_range(7);
      offset = $urandom_range(63);
      len = ($urandom_range(15) == 0) ? $urandom_range(255) : $urandom_range(7);
      burst = 2'($urandom_range(3));
    end
    return build_access(write, id, line, offset, len, size, burst, random_strobe_mode());
  endfunction

  // Stash hints are drawn only when asked for, so that runs without them draw
  // as they always did. Targets past the build are picked now and then.
  function automatic io_awuser_t random_hint();
    io_awuser_t hint;
    hint.stash  = $urandom_range(99) < stash_pct;
    hint.target = ($urandom_range(3) == 0) ? STASH_TARGET_W'($urandom) :
        STASH_TARGET_W'($urandom_range(NUM_AGENTS - 1));
    return hint;
  endfunction

  task automatic submit(io_access access);
    if (access.write && stash_pct != 0) begin
      access.user = random_hint();
    end
    if (access.write) begin
      aw_pending.push_back(access);
      w_pending.push_back(access);
    end else begin
      ar_pending.push_back(access);
    end
  endtask

  // Acceptance on AW or AR
  task automatic accept(io_access access);
    access.accepted = 1'b1;
    access.accepted_at = cycle;
    if (access.write) begin
      access.enable_at_aw = stash_enable;
      if (access.user.stash && stash_enable && access.supported) begin
        if (int'(access.user.target) < NUM_AGENTS) begin
          access.stash = 1'b1;
        end else begin
          access.stash_error = 1'b1;
          stash_out_of_range++;
        end
      end
      stash_hints_disabled += (access.user.stash && !stash_enable) ? 1 : 0;
      stash_hints_refused += (access.user.stash && !access.supported) ? 1 : 0;
    end
    if (access.write) begin
      b_expect[access.id].push_back(access);
    end else begin
      r_expect[access.id].push_back(access);
    end
    if (access.supported) begin
      if (line_busy.exists(
              access.line
          ) || (line_pending.exists(
              access.line
          ) && line_pending[access.line].size() > 0)) begin
        access.waited_line = 1'b1;
      end
      line_pending[access.line].push_back(access);
      if (access.stash_error) begin
        refused_pending.push_back(access);
      end
      if (access.write) begin
        if (write_order[access.id].size() > 0) begin
          access.waited_id = 1'b1;
        end
        write_order[access.id].push_back(access);
        writes_supported++;
        full_writes += (access.wmask == '1) ? 1 : 0;
      end else begin
        reads_supported++;
      end
      narrow_beats += (access.size < 3'd5) ? 1 : 0;
      multi_beat += (access.len != 0) ? 1 : 0;
    end else begin
      refused_pending.push_back(access);
      if (access.write) begin
        writes_refused++;
      end else begin
        reads_refused++;
      end
    end
    outstanding++;
  endtask

  // Responses
  task automatic check_r();
    io_access access;
    int beat;
    longint offset;
    if (r_expect[rid].size() == 0) begin
      fail($sformatf("R with ID %0d and no read outstanding", rid));
      return;
    end
    access = r_expect[rid][0];
    beat   = access.r_beats;
    if (rlast != (beat == int'(access.len))) begin
      fail($sformatf("read %0d beat %0d: RLAST %0d", access.serial, beat, rlast));
    end
    if (access.supported) begin
      if (rresp != RESP_OKAY) begin
        fail($sformatf("read %0d: RRESP %0d on a supported read", access.serial, rresp));
      end
      if (!access.rline_valid || !access.home_done) begin
        fail($sformatf("read %0d: R before the line came back", access.serial));
      end else begin
        for (longint b = beat_address(access, beat); b <= beat_end(access, beat); b++) begin
          offset = b % LINE_BYTES;
          if (rdata[8*(b%BUS_BYTES)+:8] !== access.rline[8*offset+:8]) begin
            fail($sformatf(
                 "read %0d beat %0d byte %0d: %h, expected %h",
                 access.serial,
                 beat,
                 offset,
                 rdata[8*(b%BUS_BYTES)+:8],
                 access.rline[8*offset+:8]
                 ));
            break;
          end
        end
      end
    end else begin
      if (rresp != RESP_SLVERR) begin
        fail($sformatf("read %0d: RRESP %0d on a refused read", access.serial, rresp));
      end
      if (rdata !== '0) begin
        fail($sformatf("read %0d: refused read returned data", access.serial));
      end
    end
    access.r_beats++;
    if (rlast) begin
      void'(r_expect[rid].pop_front());
      outstanding--;
    end
  endtask

  task automatic check_b();
    io_access access;
    if (b_expect[bid].size() == 0) begin
      fail($sformatf("B with ID %0d and no write outstanding", bid));
      return;
    end
    access = b_expect[bid].pop_front();
    if (access.supported) begin
      if (bresp != RESP_OKAY) begin
        fail($sformatf("write %0d: BRESP %0d on a supported write", access.serial, bresp));
      end
      if (!access.home_done) begin
        fail($sformatf("write %0d: B before its done", access.serial));
      end
    end else begin
      if (bresp != RESP_SLVERR) begin
        fail($sformatf("write %0d: BRESP %0d on a refused write", access.serial, bresp));
      end
      if (!access.w_done) begin
        fail($sformatf("write %0d: B before all W beats", access.serial));
      end
    end
    outstanding--;
  endtask

  task automatic check_err();
    int found;
    found = -1;
    if (err.class_ != ERR_IO_UNSUPPORTED || err.way != '0 || err.agent != '0 ||
        err.set != line_index(
            err.line
        )) begin
      fail($sformatf("error event fields %p", err));
    end
    foreach (refused_pending[i]) begin
      if (found < 0 && refused_pending[i].line == err.line) begin
        found = i;
      end
    end
    if (found < 0) begin
      fail($sformatf("error event for line %h with no refused access or stash error", err.line));
    end else begin
      refused_pending.delete(found);
    end
  endtask

  // Home stub
  task automatic check_request();
    io_access access;
    int txn;
    txn = int'(req.txn);
    if (txn >= IO_TXNS) begin
      fail($sformatf("request with txn %0d", txn));
      return;
    end
    if (txn_map[txn] != null) begin
      fail($sformatf("request reuses txn %0d while it is outstanding", txn));
    end
    if (req.agent != '0) begin
      fail("request with a nonzero agent");
    end
    if (req.op != HOP_IO_READ && req.op != HOP_IO_WRITE) begin
      fail($sformatf("request with op %s", req.op.name()));
      return;
    end
    if (!line_pending.exists(req.line) || line_pending[req.line].size() == 0) begin
      fail($sformatf("request for line %h with no access waiting", req.line));
      return;
    end
    access = line_pending[req.line][0];
    if (access.write != (req.op == HOP_IO_WRITE)) begin
      fail($sformatf(
           "line %h: %s issued, oldest access is %0d (write %0d)",
           req.line,
           req.op.name(),
           access.serial,
           access.write
           ));
      return;
    end
    if (line_busy.exists(req.line)) begin
      fail($sformatf("line %h: second transaction while one is outstanding", req.line));
    end
    if (access.write) begin
      if (!access.w_done) begin
        fail($sformatf("write %0d issued before its last W beat", access.serial));
      end
      if (req.io_full != (access.wmask == '1)) begin
        fail($sformatf("write %0d: io_full %0d", access.serial, req.io_full));
      end
      if (req.stash != access.stash) begin
        fail($sformatf("write %0d: stash %0d, expected %0d (hint %0d target %0d enable at AW %0d)",
                       access.serial, req.stash, access.stash, access.user.stash,
                       access.user.target, access.enable_at_aw));
      end
      if (access.stash && req.stash_target != agent_t'(access.user.target)) begin
        fail($sformatf("write %0d: stash target %0d, expected %0d", access.serial,
                       req.stash_target, access.user.target));
      end
      if (access.stash_error) begin
        foreach (refused_pending[i]) begin
          if (refused_pending[i] == access) begin
            fail($sformatf("write %0d reached the home before its stash error", access.serial));
          end
        end
      end
      stashes += access.stash ? 1 : 0;
      enable_cleared_after_aw += (access.stash && !stash_enable) ? 1 : 0;
      enable_set_after_aw += (access.user.stash && !access.enable_at_aw && stash_enable) ? 1 : 0;
      if (write_order[access.id][0] != access) begin
        fail($sformatf(
             "write %0d issued while an older write of ID %0d is not done", access.serial, access.id
             ));
      end
      line_waits += access.waited_line ? 1 : 0;
      id_write_waits += access.waited_id ? 1 : 0;
      write_jobs.push_back('{txn: txn, merged: 1'b0, due: cycle + $urandom_range(home_delay_max)
                           });
    end else begin
      if (req.io_full) begin
        fail("read with io_full set");
      end
      if (req.stash) begin
        fail("read with stash set");
      end
      line_waits += access.waited_line ? 1 : 0;
      read_jobs.push_back('{txn: txn, beat: 0, due: cycle + $urandom_range(home_delay_max)});
    end
    void'(line_pending[req.line].pop_front());
    line_busy[req.line] = 1'b1;
    txn_map[txn] = access;
    access.issued = 1'b1;
  endtask

  task automatic end_home(int txn);
    io_access access;
    access = txn_map[txn];
    access.home_done = 1'b1;
    line_busy.delete(access.line);
    txn_map[txn] = null;
  endtask

  // Beats and dones that the bridge samples at this edge
  task automatic consume_home_outputs();
    io_access access;
    if (rd_valid) begin
      access = txn_map[rd_txn];
      if (access == null || access.write) begin
        fail($sformatf("stub drove read data for txn %0d with no read", rd_txn));
      end else if (rd_beat) begin
        // An older read of the same ID still without its line
        for (int i = 0; i < r_expect[access.id].size(); i++) begin
          if (r_expect[access.id][i] == access) begin
            break;
          end
          if (r_expect[access.id][i].supported && !r_expect[access.id][i].home_done) begin
            read_reorders++;
            break;
          end
        end
        end_home(int'(rd_txn));
      end
    end
    if (done_valid) begin
      access = txn_map[done_txn[IO_TXN_W-1:0]];
      if (access == null || !access.write) begin
        fail($sformatf("stub drove done for txn %0d with no write", done_txn));
        return;
      end
      if (write_order[access.id][0] != access) begin
        fail($sformatf("write %0d done out of ID order", access.serial));
      end
      void'(write_order[access.id].pop_front());
      end_home(int'(done_txn[IO_TXN_W-1:0]));
    end
  endtask

  function automatic bit line_matches(io_access access);
    if (line_out.strobe !== access.wmask) begin
      return 1'b0;
    end
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (access.wmask[b] && line_out.data[b/BUS_BYTES][8*(b%BUS_BYTES)+:8] !==
          access.wline[8*b+:8]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // The merge, and later the done, read the line buffer through line_txn
  task automatic step_writes();
    io_access   access;
    line_data_t value;
    foreach (write_jobs[i]) begin
      if (write_jobs[i].txn != int'(line_txn) || write_jobs[i].due > cycle) begin
        continue;
      end
      access = txn_map[write_jobs[i].txn];
      if (!line_matches(access)) begin
        fail($sformatf(
             "write %0d: line buffer strobes %h, expected %h",
             access.serial,
             line_out.strobe,
             access.wmask
             ));
      end
      if (!write_jobs[i].merged) begin
        value = memory_line(access.line);
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (line_out.strobe[b]) begin
            value[8*b+:8] = line_out.data[b/BUS_BYTES][8*(b%BUS_BYTES)+:8];
          end
        end
        memory[access.line] = value;
        write_jobs[i].merged = 1'b1;
        write_jobs[i].due = cycle + $urandom_range(home_delay_max);
      end else begin
        done_valid <= 1'b1;
        done_txn   <= txn_t'(write_jobs[i].txn);
        write_jobs.delete(i);
      end
      break;
    end
  endtask

  task automatic drive_home();
    int pick;
    int start;
    longint soonest;
    io_access access;
    req_ready <= $urandom_range(99) < req_ready_pct;

    // Read data, one beat a cycle from any due job
    rd_valid  <= 1'b0;
    pick = -1;
    if (read_jobs.size() > 0) begin
      start = $urandom_range(read_jobs.size() - 1);
      for (int n = 0; n < read_jobs.size(); n++) begin
        if (pick < 0 && read_jobs[(start+n)%read_jobs.size()].due <= cycle) begin
          pick = (start + n) % read_jobs.size();
        end
      end
    end
    if (pick >= 0) begin
      access = txn_map[read_jobs[pick].txn];
      if (read_jobs[pick].beat == 0) begin
        access.rline = memory_line(access.line);
        access.rline_valid = 1'b1;
      end
      rd_valid <= 1'b1;
      rd_txn   <= IO_TXN_W'(read_jobs[pick].txn);
      rd_beat  <= read_jobs[pick].beat == 1;
      rd_data  <= access.rline[DATA_W*read_jobs[pick].beat+:DATA_W];
      if (read_jobs[pick].beat == 0) begin
        read_jobs[pick].beat = 1;
        read_jobs[pick].due  = cycle + $urandom_range(3);
      end else begin
        read_jobs.delete(pick);
      end
    end

    // Line buffer read port: the job due soonest
    soonest = -1;
    foreach (write_jobs[i]) begin
      if (soonest < 0 || write_jobs[i].due < write_jobs[soonest].due) begin
        soonest = i;
      end
    end
    if (soonest >= 0) begin
      line_txn <= IO_TXN_W'(write_jobs[soonest].txn);
    end else begin
      line_txn <= IO_TXN_W'($urandom_range(IO_TXNS - 1));
    end
  endtask

  // Master
  task automatic drive_master();
    io_access access;
    int beat;
    if (!awvalid || awready) begin
      awvalid <= 1'b0;
      if (aw_pending.size() > 0 && $urandom_range(99) < valid_pct) begin
        access = aw_pending[0];
        awvalid <= 1'b1;
        awid <= access.id;
        awaddr <= access.addr;
        awlen <= access.len;
        awsize <= access.size;
        awburst <= access.burst;
        awuser <= access.user;
      end
    end
    if (!arvalid || arready) begin
      arvalid <= 1'b0;
      if (ar_pending.size() > 0 && $urandom_range(99) < valid_pct) begin
        access = ar_pending[0];
        arvalid <= 1'b1;
        arid <= access.id;
        araddr <= access.addr;
        arlen <= access.len;
        arsize <= access.size;
        arburst <= access.burst;
      end
    end
    if (!wvalid || wready) begin
      wvalid <= 1'b0;
      if (w_pending.size() > 0 && $urandom_range(99) < valid_pct) begin
        access = w_pending[0];
        if (access.accepted || access.w_leads) begin
          beat = access.w_sent;
          wvalid <= 1'b1;
          wdata  <= access.wdata[beat];
          wstrb  <= access.wstrb[beat];
          wlast  <= beat == int'(access.len);
        end
      end
    end
    rready <= $urandom_range(99) < r_ready_pct;
    bready <= $urandom_range(99) < b_ready_pct;
    if (enable_flip_pct != 0 && $urandom_range(99) < enable_flip_pct) begin
      stash_enable <= !stash_enable;
    end
  endtask

  task automatic drive_junk();
    awvalid <= $urandom_range(1);
    awid <= IO_ID_W'($urandom);
    awaddr <= AXI_ADDR_W'({$urandom, $urandom});
    awlen <= 8'($urandom);
    awsize <= 3'($urandom);
    awburst <= 2'($urandom);
    awuser <= io_awuser_t'(cycle);
    arvalid <= $urandom_range(1);
    arid <= IO_ID_W'($urandom);
    araddr <= AXI_ADDR_W'({$urandom, $urandom});
    arlen <= 8'($urandom);
    arsize <= 3'($urandom);
    arburst <= 2'($urandom);
    wvalid <= $urandom_range(1);
    wdata <= random_data();
    wstrb <= AXI_STRB_W'($urandom);
    wlast <= $urandom_range(1);
    rready <= $urandom_range(1);
    bready <= $urandom_range(1);
    req_ready <= $urandom_range(1);
    rd_valid <= 1'b0;
    done_valid <= 1'b0;
    line_txn <= IO_TXN_W'($urandom_range(IO_TXNS - 1));
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end

    if (rst_n !== 1'b1) begin
      // Nothing leaves the bridge in reset
      if (awready || wready || arready || rvalid || bvalid || req_valid || err_valid) begin
        fail("bridge output active in reset");
      end
      drive_junk();
      if (offer_first) begin
        present_first();
      end
    end else begin
      if (!link_up) begin
        if (awready || wready || arready) begin
          fail("ready before link-up");
        end
        early_offers += (awvalid || arvalid || wvalid) ? 1 : 0;
      end

      // Handshakes of this edge, AW ahead of AR
      if (awvalid && awready) begin
        accept(aw_pending.pop_front());
      end
      if (arvalid && arready) begin
        accept(ar_pending.pop_front());
      end
      if (wvalid && wready) begin
        w_pending[0].w_sent++;
        if (w_pending[0].w_sent == int'(w_pending[0].len) + 1) begin
          w_pending[0].w_done = 1'b1;
          void'(w_pending.pop_front());
        end
      end
      if (rvalid && rready) begin
        check_r();
      end
      if (bvalid && bready) begin
        check_b();
      end
      r_stalls += (rvalid && !rready) ? 1 : 0;
      b_stalls += (bvalid && !bready) ? 1 : 0;
      req_stalls += (req_valid && !req_ready) ? 1 : 0;
      if (err_valid) begin
        check_err();
      end

      // Request port
      if (req_held && (!req_valid || req !== req_last)) begin
        fail("request dropped or changed before ready");
      end
      req_held = req_valid && !req_ready;
      req_last = req;
      if (req_valid && req_ready) begin
        check_request();
      end

      consume_home_outputs();
      done_valid <= 1'b0;
      step_writes();
      drive_home();
      drive_master();
    end
  end

  // Phases
  task automatic clear_state();
    aw_pending.delete();
    w_pending.delete();
    ar_pending.delete();
    for (int i = 0; i < NUM_IDS; i++) begin
      r_expect[i].delete();
      b_expect[i].delete();
      write_order[i].delete();
    end
    line_pending.delete();
    line_busy.delete();
    refused_pending.delete();
    read_jobs.delete();
    write_jobs.delete();
    for (int i = 0; i < IO_TXNS; i++) begin
      txn_map[i] = null;
    end
    req_held = 1'b0;
    outstanding = 0;
  endtask

  // The master and home are reset with the bridge. The first accesses are
  // offered in the first cycle after reset, long before link-up.

  task automatic present_first();
    io_access access;
    access = aw_pending[0];
    awvalid <= 1'b1;
    awid <= access.id;
    awaddr <= access.addr;
    awlen <= access.len;
    awsize <= access.size;
    awburst <= access.burst;
    awuser <= access.user;
    wvalid <= 1'b1;
    wdata <= access.wdata[0];
    wstrb <= access.wstrb[0];
    wlast <= access.len == 0;
    access = ar_pending[0];
    arvalid <= 1'b1;
    arid <= access.id;
    araddr <= access.addr;
    arlen <= access.len;
    arsize <= access.size;
    arburst <= access.burst;
  endtask

  task automatic apply_reset(int hold);
    io_access first_write;
    rst_n   = 1'b0;
    link_up = 1'b0;
    clear_state();
    repeat (hold) @(negedge clk);
    first_write = random_access(1'b1);
    first_write.w_leads = 1'b1;
    submit(first_write);
    submit(random_access(1'b0));
    offer_first = 1'b1;
    @(negedge clk);
    offer_first = 1'b0;
    rst_n = 1'b1;
    repeat (2 + $urandom_range(20)) @(negedge clk);
    link_up = 1'b1;
  endtask

  function automatic bit idle();
    return outstanding == 0 && aw_pending.size() == 0 && ar_pending.size() == 0 &&
        w_pending.size() == 0 && refused_pending.size() == 0 && read_jobs.size() == 0 &&
        write_jobs.size() == 0;
  endfunction

  function automatic bit home_busy();
    foreach (txn_map[i]) begin
      if (txn_map[i] != null) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic drain(string phase);
    int waited;
    waited = 0;
    while (!idle() && waited < DRAIN_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (!idle()) begin
      fail($sformatf(
           "%s: not drained, %0d outstanding, %0d AW %0d W %0d AR pending, %0d unlogged",
           phase,
           outstanding,
           aw_pending.size(),
           w_pending.size(),
           ar_pending.size(),
           refused_pending.size()
           ));
    end
  endtask

  task automatic random_traffic(int count, int write_pct);
    for (int n = 0; n < count; n++) begin
      while (aw_pending.size() + ar_pending.size() > 6) begin
        @(negedge clk);
      end
      submit(random_access($urandom_range(99) < write_pct));
      if ($urandom_range(3) == 0) begin
        repeat ($urandom_range(6)) @(negedge clk);
      end
    end
  endtask

  task automatic set_knobs(int r_pct, int b_pct, int q_pct, int v_pct, int delay, int pool,
                           int ids);
    r_ready_pct = r_pct;
    b_ready_pct = b_pct;
    req_ready_pct = q_pct;
    valid_pct = v_pct;
    home_delay_max = delay;
    pool_size = pool;
    id_count = ids;
    id_base = $urandom_range(NUM_IDS - ids);
  endtask

  // Each kind of access once, written then read back
  task automatic directed();
    line_addr_t line;
    line = line_pool[0];
    set_knobs(100, 100, 100, 100, 3, 1, 1);

    // Supported
    submit(build_access(1'b1, 1, line, 8, 0, 2, BURST_INCR, 0));
    submit(build_access(1'b0, 1, line, 8, 0, 2, BURST_INCR, 0));
    submit(build_access(1'b1, 2, line, 32, 0, 5, BURST_FIXED, 0));
    submit(build_access(1'b0, 2, line, 32, 0, 5, BURST_WRAP, 0));
    submit(build_access(1'b1, 3, line, 0, 1, 5, BURST_INCR, 0));
    submit(build_access(1'b0, 3, line, 0, 1, 5, BURST_INCR, 0));
    submit(build_access(1'b1, 4, line, 0, 15, 2, BURST_INCR, 1));
    submit(build_access(1'b0, 4, line, 0, 7, 3, BURST_INCR, 0));
    submit(build_access(1'b1, 5, line, 3, 3, 2, BURST_INCR, 0));
    submit(build_access(1'b0, 5, line, 3, 3, 2, BURST_INCR, 0));
    submit(build_access(1'b1, 6, line, 0, 63, 0, BURST_INCR, 0));
    submit(build_access(1'b0, 6, line, 17, 46, 0, BURST_INCR, 0));
    submit(build_access(1'b1, 7, line, 40, 0, 3, BURST_INCR, 2));
    drain("directed supported");

    // Refused: crossing, beat over 32 bytes, FIXED and WRAP bursts, too long
    submit(build_access(1'b1, 8, line, 48, 1, 5, BURST_INCR, 0));
    submit(build_access(1'b0, 8, line, 48, 1, 5, BURST_INCR, 0));
    submit(build_access(1'b1, 9, line, 0, 0, 6, BURST_INCR, 0));
    submit(build_access(1'b0, 9, line, 0, 0, 6, BURST_INCR, 0));
    submit(build_access(1'b1, 10, line, 0, 1, 2, BURST_FIXED, 0));
    submit(build_access(1'b0, 10, line, 0, 3, 2, BURST_WRAP, 0));
    submit(build_access(1'b1, 11, line, 0, 64, 0, BURST_INCR, 0));
    submit(build_access(1'b0, 11, line, 1, 255, 3, BURST_INCR, 0));
    submit(build_access(1'b1, 12, line, 60, 0, 7, BURST_INCR, 0));
    drain("directed refused");

    // Supported again on the same line, to see that the refused ones left it alone
    submit(build_access(1'b0, 13, line, 0, 1, 5, BURST_INCR, 0));
    drain("directed read back");
  endtask

  function automatic io_access stash_write(int id, line_addr_t line, int offset, int len,
                                           int size, logic [1:0] burst, int target);
    io_access access;
    access = build_access(1'b1, id, line, offset, len, size, burst, 0);
    access.user = '{stash: 1'b1, target: STASH_TARGET_W'(target)};
    return access;
  endfunction

  // Submit a stashed write, and once its AW is taken set the enable to the
  // given value
  task automatic stash_then_enable(io_access access, bit enable_after);
    submit(access);
    while (!access.accepted) begin
      @(negedge clk);
    end
    stash_enable = enable_after;
  endtask

  // Stash hints: carried targets, the enable taken at AW only, targets past
  // the build and refused accesses with a hint
  task automatic directed_stash();
    line_addr_t line;
    line = line_pool[1];
    set_knobs(100, 100, 100, 100, 3, 1, 1);
    stash_enable = 1'b1;
    submit(stash_write(1, line, 0, 1, 5, BURST_INCR, 1));
    submit(stash_write(2, line, 8, 0, 2, BURST_INCR, NUM_AGENTS - 1));
    submit(stash_write(3, line, 0, 1, 5, BURST_INCR, 0));
    drain("stash targets");

    // Target outside the build, small build only: logged once, no stash, OKAY
    submit(stash_write(4, line, 0, 1, 5, BURST_INCR, (1 << STASH_TARGET_W) - 1));
    submit(stash_write(5, line, 4, 0, 2, BURST_INCR, NUM_AGENTS % (1 << STASH_TARGET_W)));
    drain("stash target out of range");

    // Refused with a hint, in range and out of range: one event each, no stash
    submit(stash_write(6, line, 48, 1, 5, BURST_INCR, 0));
    submit(stash_write(7, line, 0, 0, 6, BURST_INCR, (1 << STASH_TARGET_W) - 1));
    drain("stash refused");

    // The enable counts at the AW handshake and nowhere else
    stash_enable = 1'b0;
    stash_then_enable(stash_write(8, line, 0, 1, 5, BURST_INCR, 2), 1'b1);
    drain("stash enable set after AW");
    stash_then_enable(stash_write(9, line, 0, 1, 5, BURST_INCR, 3), 1'b0);
    drain("stash enable cleared after AW");
    stash_enable = 1'b1;
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    serial = 0;
    offer_first = 1'b0;
    stash_enable = 1'b1;
    // Start high so that the reset below is an edge the flops see
    rst_n = 1'b1;
    #1;
    for (int i = 0; i < POOL_MAX; i++) begin
      line_pool[i] = {$urandom, $urandom};
    end

    apply_reset(3);
    directed();

    // One or two hot lines
    set_knobs(80, 80, 60, 80, 20, 1 + $urandom_range(1), 4);
    random_traffic(200, 50);
    drain("line contention");

    // One ID, with slow and uneven home latency
    set_knobs(90, 90, 80, 90, 60, 8, 1);
    random_traffic(200, 50);
    drain("same ID");

    // R and B held off
    set_knobs(10, 10, 70, 100, 8, 4, 3);
    random_traffic(150, 50);
    drain("backpressure");

    // Everything random
    set_knobs(20 + $urandom_range(80), 20 + $urandom_range(80), 20 + $urandom_range(80),
              30 + $urandom_range(70), 1 + $urandom_range(40), 1 + $urandom_range(POOL_MAX - 1),
              1 + $urandom_range(7));
    random_traffic(400, $urandom_range(100));
    drain("random");

    // Reset with transactions outstanding
    for (int round = 0; round < 3; round++) begin
      set_knobs(50, 50, 50, 100, 30, 3, 3);
      for (int n = 0; n < 40 && !(outstanding >= 3 && home_busy()); n++) begin
        submit(random_access($urandom_range(1) == 1));
        repeat (1 + $urandom_range(4)) @(negedge clk);
      end
      while (outstanding != 0 && !home_busy()) begin
        @(negedge clk);
      end
      mid_traffic_resets += home_busy() ? 1 : 0;
      apply_reset(1 + $urandom_range(4));
      set_knobs(90, 90, 90, 90, 6, 3, 3);
      random_traffic(30, 50);
      drain("after reset");
    end

    // Stash hints, directed and then random with the enable flipping
    directed_stash();
    set_knobs(70, 70, 70, 80, 10, 3, 3);
    stash_pct = 60;
    enable_flip_pct = 10;
    random_traffic(300, 80);
    drain("stash random");
    stash_pct = 0;
    enable_flip_pct = 0;
    stash_enable = 1'b1;

    // What the run must have exercised
    $display("reads %0d supported %0d refused, writes %0d supported %0d refused (%0d full)",
             reads_supported, reads_refused, writes_supported, writes_refused, full_writes);
    $display("narrow %0d, multi-beat %0d, line waits %0d, ID write waits %0d, read reorders %0d",
             narrow_beats, multi_beat, line_waits, id_write_waits, read_reorders);
    $display("stall cycles R %0d B %0d request %0d, early offers %0d, resets %0d, %0d cycles",
             r_stalls, b_stalls, req_stalls, early_offers, mid_traffic_resets, cycle);
    $display("stashes %0d, hints with the enable low %0d, out of range %0d, refused %0d",
             stashes, stash_hints_disabled, stash_out_of_range, stash_hints_refused);
    $display("enable cleared after AW %0d, set after AW %0d", enable_cleared_after_aw,
             enable_set_after_aw);
    if (stashes == 0 || stash_hints_disabled == 0 || stash_hints_refused == 0 ||
        enable_cleared_after_aw == 0 || enable_set_after_aw == 0 ||
        (NUM_AGENTS < (1 << STASH_TARGET_W) && stash_out_of_range == 0)) begin
      fail("a stash stimulus class was never reached");
    end
    if (reads_refused == 0 || writes_refused == 0 || full_writes == 0 || narrow_beats == 0 ||
        multi_beat == 0 || line_waits == 0 || id_write_waits == 0 || read_reorders == 0 ||
        r_stalls == 0 || b_stalls == 0 || req_stalls == 0 || early_offers == 0 ||
        mid_traffic_resets == 0) begin
      fail("a stimulus class was never reached");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
