// I/O master on the slice's AXI4 slave port
module sph_tb_io_master
  import sph_pkg::*;
  import sph_tb_pkg::*;
  import sph_tb_agent_pkg::sph_model_io_write_begin;
  import sph_tb_agent_pkg::sph_model_io_write_done;
  import sph_tb_agent_pkg::sph_model_io_read_begin;
  import sph_tb_agent_pkg::sph_model_io_read_check;
  import sph_tb_agent_pkg::sph_home_io_begin;
  import sph_tb_agent_pkg::sph_home_io_data;
  import sph_tb_agent_pkg::sph_home_io_end;
  import sph_tb_agent_pkg::sph_home_io_stash;
  import sph_tb_agent_pkg::sph_home_io_partial;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  link_up_i,
    input  logic                  junk_i,
    input  slice_t                slice_i,
    output logic [IO_ID_W-1:0]    awid_o,
    output logic [AXI_ADDR_W-1:0] awaddr_o,
    output logic [7:0]            awlen_o,
    output logic [2:0]            awsize_o,
    output logic [1:0]            awburst_o,
    output io_awuser_t            awuser_o,
    output logic                  awvalid_o,
    input  logic                  awready_i,
    output logic [AXI_DATA_W-1:0] wdata_o,
    output logic [AXI_STRB_W-1:0] wstrb_o,
    output logic                  wlast_o,
    output logic                  wvalid_o,
    input  logic                  wready_i,
    input  logic [IO_ID_W-1:0]    bid_i,
    input  logic [1:0]            bresp_i,
    input  logic                  bvalid_i,
    output logic                  bready_o,
    output logic [IO_ID_W-1:0]    arid_o,
    output logic [AXI_ADDR_W-1:0] araddr_o,
    output logic [7:0]            arlen_o,
    output logic [2:0]            arsize_o,
    output logic [1:0]            arburst_o,
    output logic                  arvalid_o,
    input  logic                  arready_i,
    input  logic [IO_ID_W-1:0]    rid_i,
    input  logic [AXI_DATA_W-1:0] rdata_i,
    input  logic [1:0]            rresp_i,
    input  logic                  rlast_i,
    input  logic                  rvalid_i,
    output logic                  rready_o
);

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned BUS_BYTES = AXI_STRB_W;
  localparam longint unsigned PROBE_REGION = 64'h3e0_0000;
  // CTRL and its STASH_EN bit, as the register map gives them
  localparam logic [APB_ADDR_W-1:0] CTRL_OFFSET = 12'h010;
  localparam int unsigned STASH_EN_BIT = 2;

  typedef logic [LINE_BYTES*8-1:0] line_image_t;

  class io_access_c;
    int              handle;
    bit              write;
    int unsigned     id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     size;
    logic [1:0]      burst;
    // Stash hint as sent, and whether the bridge takes it: enabled at AW, a
    // supported access and a target of this build
    bit              stash;
    int unsigned     target;
    bit              stash_taken;
    logic [AXI_DATA_W-1:0] wdata[$];
    logic [AXI_STRB_W-1:0] wstrb[$];
    bit              supported;
    longint unsigned line;
    longint unsigned mask;
    line_image_t     image;
    int              model_handle;
    int              home_id;
    bit              home_answered;
    longint          first_version;
    bit              probe;
    int unsigned     beats_done;
    bit              done;
    logic [1:0]      resp;
    longint          posted;
    longint          accepted;
    longint          all_in;
    longint          first_response;
    longint          finished;
  endclass

  // Knobs
  int unsigned bready_pct = 100;
  int unsigned rready_pct = 100;
  int unsigned gap_pct = 0;
  bit          hold_b = 1'b0;
  bit          hold_r = 1'b0;
  bit          trace = 1'b0;
  // The probe after a reset is a read, plus a write where the test allows new data in memory
  bit          probe_write = 1'b0;
  // Stash hints of post_random: the share of writes that carry one, the share
  // of those that name an agent past the build's last, and the agents named
  int unsigned stash_pct = 0;
  int unsigned stash_bad_pct = 0;
  logic [31:0] stash_targets = '1;

  // CTRL.STASH_EN as the bridge samples it, followed from the APB writes
  bit          stash_enable = 1'b1;

  // Accesses by handle and their queues
  io_access_c  accesses[int];
  int          aw_queue[$];
  int          ar_queue[$];
  int          w_queue[$];
  int          b_wait[int unsigned][$];
  int          r_wait[int unsigned][$];
  int          next_handle = 1;
  int unsigned generation = 0;
  longint      cycle = 0;
  int unsigned probes = 0;
  int unsigned open_count = 0;

  // Supported writes that may reach memory with partial strobes, per line
  typedef struct {
    longint unsigned mask;
    bit              stash_taken;
    int              home_id;
  } partial_t;

  partial_t    partial_writes[longint unsigned][$];

  // Statistics
  int unsigned writes_done;
  int unsigned reads_done;
  int unsigned refused_done;
  int unsigned probes_done;
  int unsigned errors_seen;
  int unsigned stash_writes;
  int unsigned stash_ignored;

  // Presented transfers
  io_access_c            aw_current;
  io_access_c            ar_current;
  io_access_c            w_current;
  int unsigned           w_beat;
  logic                  aw_valid_q;
  logic [IO_ID_W-1:0]    aw_id_q;
  logic [AXI_ADDR_W-1:0] aw_addr_q;
  logic [7:0]            aw_len_q;
  logic [2:0]            aw_size_q;
  logic [1:0]            aw_burst_q;
  io_awuser_t            aw_user_q;
  logic                  ar_valid_q;
  logic [IO_ID_W-1:0]    ar_id_q;
  logic [AXI_ADDR_W-1:0] ar_addr_q;
  logic [7:0]            ar_len_q;
  logic [2:0]            ar_size_q;
  logic [1:0]            ar_burst_q;
  logic                  w_valid_q;
  logic [AXI_DATA_W-1:0] w_data_q;
  logic [AXI_STRB_W-1:0] w_strb_q;
  logic                  w_last_q;
  logic                  bready_q;
  logic                  rready_q;

  // Address and lanes of a beat
  function automatic longint unsigned beat_address(io_access_c access, int unsigned beat);
    longint unsigned bytes = longint'(1) << access.size;
    longint unsigned aligned = access.addr & ~(bytes - 1);
    longint unsigned wrap_bytes = bytes * longint'(access.len + 1);
    longint unsigned wrap_base = aligned & ~(wrap_bytes - 1);
    if (beat == 0 || access.burst == BURST_FIXED) return access.addr;
    if (access.burst == BURST_WRAP) return wrap_base + ((aligned + beat * bytes - wrap_base) % wrap_bytes);
    return aligned + longint'(beat) * bytes;
  endfunction

  function automatic logic [AXI_STRB_W-1:0] beat_lanes(io_access_c access, int unsigned beat);
    longint unsigned address = beat_address(access, beat);
    longint unsigned bytes = longint'(1) << access.size;
    longint unsigned last = (address & ~(bytes - 1)) + bytes - 1;
    logic [AXI_STRB_W-1:0] lanes = '0;
    if (access.size > 5) return '1;
    for (longint unsigned byte_address = address; byte_address <= last; byte_address++) begin
      lanes[byte_address%BUS_BYTES] = 1'b1;
    end
    return lanes;
  endfunction

  // One line, beats of 32 bytes at most, INCR unless a single beat
  function automatic bit is_supported(io_access_c access);
    longint unsigned bytes = longint'(1) << access.size;
    longint unsigned last = (access.addr & ~(bytes - 1)) + bytes * longint'(access.len + 1) - 1;
    if (access.size > 5) return 1'b0;
    if (access.len != 0 && access.burst != BURST_INCR) return 1'b0;
    return (access.addr >> LINE_OFFSET_W) == (last >> LINE_OFFSET_W);
  endfunction

  function automatic io_access_c make_access(bit write, int unsigned id, longint unsigned addr, int unsigned len,
                                             int unsigned size, logic [1:0] burst);
    io_access_c access = new();
    access.handle = next_handle++;
    access.write = write;
    access.id = id % (1 << IO_ID_W);
    access.addr = addr;
    access.len = len;
    access.size = size;
    access.burst = burst;
    access.line = addr >> LINE_OFFSET_W;
    access.supported = is_supported(access);
    access.mask = 0;
    access.image = '0;
    access.posted = cycle;
    accesses[access.handle] = access;
    open_count++;
    return access;
  endfunction

  // A write of the bytes of image under mask, in the beats the shape gives,
  // with a stash hint for target when stash is set
  function automatic int post_write(int unsigned id, longint unsigned addr, int unsigned len, int unsigned size,
                                    logic [1:0] burst, line_image_t image, longint unsigned mask, bit stash = 1'b0,
                                    int unsigned target = 0);
    io_access_c access = make_access(1'b1, id, addr, len, size, burst);
    access.stash = stash;
    access.target = target % (1 << STASH_TARGET_W);
    for (int unsigned beat = 0; beat <= len; beat++) begin
      logic [AXI_STRB_W-1:0] lanes = beat_lanes(access, beat);
      longint unsigned base = beat_address(access, beat) & ~longint'(BUS_BYTES - 1);
      logic [AXI_DATA_W-1:0] data = {8{$urandom}};
      logic [AXI_STRB_W-1:0] strobes = '0;
      for (int unsigned lane = 0; lane < BUS_BYTES; lane++) begin
        int unsigned offset = int'((base + lane) % LINE_BYTES);
        if (lanes[lane] && mask[offset]) begin
          strobes[lane] = 1'b1;
          data[lane*8+:8] = image[offset*8+:8];
          if (access.supported) begin
            access.mask[offset] = 1'b1;
            access.image[offset*8+:8] = image[offset*8+:8];
          end
        end
      end
      access.wdata.push_back(data);
      access.wstrb.push_back(strobes);
    end
    aw_queue.push_back(access.handle);
    return access.handle;
  endfunction

  // A stashed write of the bytes of image under mask
  function automatic int post_stash_write(int unsigned id, longint unsigned addr, int unsigned len, int unsigned size,
                                          logic [1:0] burst, line_image_t image, longint unsigned mask,
                                          int unsigned target);
    return post_write(id, addr, len, size, burst, image, mask, 1'b1, target);
  endfunction

  function automatic int post_read(int unsigned id, longint unsigned addr, int unsigned len, int unsigned size,
                                   logic [1:0] burst);
    io_access_c access = make_access(1'b0, id, addr, len, size, burst);
    ar_queue.push_back(access.handle);
    return access.handle;
  endfunction

  // Random narrow or full beats inside the line, one beat or an INCR burst
  function automatic void random_shape(longint unsigned line, output longint unsigned addr, output int unsigned len,
                                       output int unsigned size);
    int unsigned beats_left;
    size = $urandom_range(5, 0);
    addr = (line << LINE_OFFSET_W) + longint'($urandom_range(LINE_BYTES - 1, 0));
    if ($urandom_range(3, 0) == 0) addr = addr & ~((longint'(1) << size) - 1);
    beats_left = (LINE_BYTES - int'((addr & ~((longint'(1) << size) - 1)) % LINE_BYTES)) >> size;
    len = beats_left <= 1 || $urandom_range(2, 0) == 0 ? 0 : $urandom_range(beats_left - 1, 1);
  endfunction

  // Shapes the bridge must refuse (across the line end, beats over 32 bytes, bursts other than INCR)
  function automatic void refused_shape(longint unsigned line, output longint unsigned addr, output int unsigned len,
                                        output int unsigned size, output logic [1:0] burst);
    burst = BURST_INCR;
    unique case ($urandom_range(3, 0))
      0: begin
        size = $urandom_range(5, 2);
        addr = (line << LINE_OFFSET_W) + LINE_BYTES - (longint'(1) << size);
        len = $urandom_range(3, 1);
      end
      1: begin
        size = $urandom_range(7, 6);
        addr = line << LINE_OFFSET_W;
        len = 0;
      end
      2: begin
        size = $urandom_range(3, 0);
        addr = (line << LINE_OFFSET_W) + (longint'(1) << size) * 4;
        len = 1;
        burst = BURST_FIXED;
      end
      default: begin
        size = 4;
        addr = line << LINE_OFFSET_W;
        len = 1;
        burst = BURST_WRAP;
      end
    endcase
  endfunction

  function automatic int post_random(longint unsigned line, int unsigned id, int unsigned pct_write,
                                     int unsigned pct_refused);
    longint unsigned addr;
    int unsigned len;
    int unsigned size;
    logic [1:0] burst = BURST_INCR;
    bit write = chance(pct_write);
    line_image_t image = {16{$urandom}};
    longint unsigned mask = chance(30) ? '1 : {$urandom, $urandom};
    if (chance(pct_refused)) refused_shape(line, addr, len, size, burst);
    else random_shape(line, addr, len, size);
    if (len == 0 && burst == BURST_INCR) begin
      if (chance(10)) burst = chance(50) ? BURST_FIXED : BURST_WRAP;
    end
    if (write && stash_pct != 0) begin
      if (chance(stash_pct)) return post_write(id, addr, len, size, burst, image, mask, 1'b1, random_target());
    end
    if (write) return post_write(id, addr, len, size, burst, image, mask);
    return post_read(id, addr, len, size, burst);
  endfunction

  // A target among stash_targets, or past the last agent for stash_bad_pct of
  // the hints where the build leaves target numbers unused
  function automatic int unsigned random_target();
    int unsigned choices[$];
    if (sph_cfg_pkg::NUM_AGENTS < (1 << STASH_TARGET_W)) begin
      if (chance(stash_bad_pct)) return $urandom_range((1 << STASH_TARGET_W) - 1, sph_cfg_pkg::NUM_AGENTS);
    end
    for (int unsigned a = 0; a < sph_cfg_pkg::NUM_AGENTS; a++) begin
      if (stash_targets[a]) choices.push_back(a);
    end
    if (choices.size() == 0) return 0;
    return choices[$urandom_range(choices.size() - 1, 0)];
  endfunction

  function automatic bit is_done(int handle);
    return !accesses.exists(handle) || accesses[handle].done;
  endfunction

  task automatic wait_done(int handle, int timeout = 20000);
    int unsigned started = generation;
    int waited = 0;
    while (!is_done(handle) && generation == started) begin
      @(posedge clk_i);
      waited++;
      if (waited > timeout) begin
        $error("I/O master: access %0d (ID %0d line 0x%0h) not done after %0d cycles", handle,
               accesses[handle].id, accesses[handle].line, timeout);
        return;
      end
    end
  endtask

  function automatic int unsigned outstanding();
    return open_count;
  endfunction

  task automatic wait_idle(int timeout = 40000);
    int waited = 0;
    while (outstanding() != 0) begin
      @(posedge clk_i);
      waited++;
      if (waited > timeout) begin
        foreach (accesses[handle]) begin
          if (!accesses[handle].done) begin
            $display("I/O master: open %s %0d ID %0d addr 0x%0h len %0d size %0d, %0d beats done",
                     accesses[handle].write ? "write" : "read", handle, accesses[handle].id, accesses[handle].addr,
                     accesses[handle].len, accesses[handle].size, accesses[handle].beats_done);
          end
        end
        $error("I/O master: %0d accesses still open after %0d cycles", outstanding(), timeout);
        return;
      end
    end
  endtask

  // Done accesses are forgotten unless a test still wants their results
  function automatic void forget_done();
    int done_handles[$];
    foreach (accesses[handle]) begin
      if (accesses[handle].done) done_handles.push_back(handle);
    end
    foreach (done_handles[i]) accesses.delete(done_handles[i]);
  endfunction

  // Memory may see partial strobes only for a supported write to a line that
  // no cache owned, and never for one whose stash went ahead. An unstashed
  // write of the same bytes is taken first.
  function automatic bit take_partial(longint unsigned line, longint unsigned strobes);
    int chosen = -1;
    partial_t partial;
    if (!partial_writes.exists(line)) return 1'b0;
    foreach (partial_writes[line][i]) begin
      if (partial_writes[line][i].mask == strobes &&
          (chosen < 0 || (partial_writes[line][chosen].stash_taken && !partial_writes[line][i].stash_taken))) begin
        chosen = i;
      end
    end
    if (chosen < 0) return 1'b0;
    partial = partial_writes[line][chosen];
    partial_writes[line].delete(chosen);
    if (partial.stash_taken && sph_home_io_partial(longint'(line), partial.home_id) != 0) begin
      $error("I/O master: stashed write of line 0x%0h went to memory with strobes %h, not every strobe", line,
             strobes);
    end
    return 1'b1;
  endfunction

  function automatic void reset_state();
    int open_handles[$];
    foreach (accesses[handle]) begin
      if (!accesses[handle].done) open_handles.push_back(handle);
    end
    foreach (open_handles[i]) accesses.delete(open_handles[i]);
    open_count = 0;
    aw_queue.delete();
    ar_queue.delete();
    w_queue.delete();
    b_wait.delete();
    r_wait.delete();
    partial_writes.delete();
    aw_current = null;
    ar_current = null;
    w_current = null;
    w_beat = 0;
    generation++;
  endfunction

  // The first beat of a response tells the home model that the access was served
  function automatic void home_answered(int handle);
    io_access_c access = accesses[handle];
    if (!access.supported || access.home_answered) return;
    access.home_answered = 1'b1;
    sph_home_io_end(longint'(access.line), access.home_id);
  endfunction

  // Responses, checked in order per ID against the support rule and the model

  function automatic void take_b();
    io_access_c access;
    int unsigned id = int'(bid_i);
    logic [1:0] expected;
    if (!b_wait.exists(id) || b_wait[id].size() == 0) begin
      $error("I/O master: B with ID %0d and no write outstanding", id);
      return;
    end
    access = accesses[b_wait[id].pop_front()];
    access.first_response = cycle;
    expected = access.supported ? RESP_OKAY : RESP_SLVERR;
    if (bresp_i != expected) begin
      errors_seen++;
      $error("I/O master: write ID %0d addr 0x%0h len %0d size %0d burst %0d answered %0d, expected %0d", id,
             access.addr, access.len, access.size, access.burst, bresp_i, expected);
    end
    if (access.beats_done != access.len + 1) begin
      $error("I/O master: B for write ID %0d addr 0x%0h before all its beats", id, access.addr);
    end
    if (access.supported) begin
      sph_model_io_write_done(longint'(access.line), access.model_handle);
      writes_done++;
    end else begin
      refused_done++;
    end
    access.resp = bresp_i;
    access.done = 1'b1;
    probes_done += access.probe;
    open_count--;
    access.finished = cycle;
    if (trace) $display("%0d io   B id %0d line 0x%0h resp %0d", cycle, id, access.line, bresp_i);
  endfunction

  function automatic void take_r();
    io_access_c access;
    int unsigned id = int'(rid_i);
    logic [1:0] expected;
    logic [AXI_STRB_W-1:0] lanes;
    longint unsigned base;
    if (!r_wait.exists(id) || r_wait[id].size() == 0) begin
      $error("I/O master: R with ID %0d and no read outstanding", id);
      return;
    end
    access = accesses[r_wait[id][0]];
    if (access.beats_done == 0) access.first_response = cycle;
    expected = access.supported ? RESP_OKAY : RESP_SLVERR;
    if (rresp_i != expected) begin
      errors_seen++;
      $error("I/O master: read ID %0d addr 0x%0h len %0d size %0d burst %0d beat %0d answered %0d, expected %0d", id,
             access.addr, access.len, access.size, access.burst, access.beats_done, rresp_i, expected);
    end
    if (rlast_i != (access.beats_done == access.len)) begin
      $error("I/O master: read ID %0d addr 0x%0h beat %0d of %0d with RLAST %0d", id, access.addr,
             access.beats_done, access.len + 1, rlast_i);
    end
    if (!access.supported) begin
      if (rdata_i != '0) $error("I/O master: refused read ID %0d addr 0x%0h returned data", id, access.addr);
    end else begin
      lanes = beat_lanes(access, access.beats_done);
      base = beat_address(access, access.beats_done) & ~longint'(BUS_BYTES - 1);
      for (int unsigned lane = 0; lane < BUS_BYTES; lane++) begin
        if (lanes[lane]) begin
          int unsigned offset = int'((base + lane) % LINE_BYTES);
          access.mask[offset] = 1'b1;
          access.image[offset*8+:8] = rdata_i[lane*8+:8];
        end
      end
    end
    access.beats_done++;
    if (rlast_i || access.beats_done > access.len) begin
      void'(r_wait[id].pop_front());
      if (access.supported) begin
        if ($isunknown(access.image)) $error("I/O master: read ID %0d addr 0x%0h returned unknown data", id, access.addr);
        else void'(sph_model_io_read_check(longint'(access.line), access.first_version, access.home_id,
                                           longint'(access.mask), access.image));
        reads_done++;
      end else begin
        refused_done++;
      end
      access.resp = rresp_i;
      access.done = 1'b1;
      probes_done += access.probe;
      open_count--;
      access.finished = cycle;
      if (trace) $display("%0d io   R id %0d line 0x%0h resp %0d", cycle, id, access.line, rresp_i);
    end
  endfunction

  // Probe transfers offered in the first cycle after reset, and held until taken
  function automatic void start_probes();
    longint unsigned line = PROBE_REGION + longint'(probes++) * longint'(1 << sph_cfg_pkg::SLICE_BITS) +
        longint'(slice_i);
    int handle;
    if (probe_write) begin
      handle = post_write(0, (line << LINE_OFFSET_W) + 16, 0, 3, BURST_INCR, {16{$urandom}}, '1);
      accesses[handle].probe = 1'b1;
      aw_queue.pop_back();
      aw_queue.push_front(handle);
    end
    handle = post_read(0, line << LINE_OFFSET_W, 1, 5, BURST_INCR);
    accesses[handle].probe = 1'b1;
    ar_queue.pop_back();
    ar_queue.push_front(handle);
  endfunction

  function automatic longint unsigned probe_address();
    return (PROBE_REGION + longint'(probes) * longint'(1 << sph_cfg_pkg::SLICE_BITS) + longint'(slice_i))
        << LINE_OFFSET_W;
  endfunction

  function automatic void present_aw();
    aw_current = accesses[aw_queue[0]];
    aw_valid_q <= 1'b1;
    aw_id_q <= IO_ID_W'(aw_current.id);
    aw_addr_q <= AXI_ADDR_W'(aw_current.addr);
    aw_len_q <= 8'(aw_current.len);
    aw_size_q <= 3'(aw_current.size);
    aw_burst_q <= aw_current.burst;
    aw_user_q <= '{stash: aw_current.stash, target: STASH_TARGET_W'(aw_current.target)};
  endfunction

  function automatic void present_ar();
    ar_current = accesses[ar_queue[0]];
    ar_valid_q <= 1'b1;
    ar_id_q <= IO_ID_W'(ar_current.id);
    ar_addr_q <= AXI_ADDR_W'(ar_current.addr);
    ar_len_q <= 8'(ar_current.len);
    ar_size_q <= 3'(ar_current.size);
    ar_burst_q <= ar_current.burst;
  endfunction

  initial trace = $test$plusargs("TRACE");

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_state();
      stash_enable = 1'b1;
      aw_valid_q <= 1'b0;
      ar_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
      w_data_q <= '0;
      w_strb_q <= '0;
      w_last_q <= 1'b0;
      bready_q <= 1'b0;
      rready_q <= 1'b0;
    end else begin
      bit aw_done;
      bit ar_done;
      bit w_done;
      cycle++;
      aw_done = awvalid_o && awready_i;
      ar_done = arvalid_o && arready_i;
      w_done = wvalid_o && wready_i;

      if (!link_up_i && (aw_done || ar_done || w_done)) begin
        $error("I/O master: the slice took a transfer before link-up");
      end
      if (!link_up_i && (bvalid_i || rvalid_i)) $error("I/O master: response before link-up");

      // The probes were on the port in the cycle just ended
      if (junk_i && !ar_valid_q) start_probes();

      if (aw_done) begin
        automatic io_access_c access = accesses[aw_queue.pop_front()];
        access.accepted = cycle;
        if (access.supported) access.home_id = sph_home_io_begin(longint'(access.line), 1, longint'(access.mask));
        access.stash_taken = access.stash && stash_enable && access.supported &&
            access.target < sph_cfg_pkg::NUM_AGENTS;
        if (access.stash_taken) begin
          stash_writes++;
          sph_home_io_stash(longint'(access.line), access.home_id, int'(access.target));
        end else if (access.stash) begin
          stash_ignored++;
        end
        b_wait[access.id].push_back(access.handle);
        w_queue.push_back(access.handle);
        if (trace) $display("%0d io   AW id %0d addr 0x%0h len %0d size %0d%s", cycle, access.id, access.addr,
                            access.len, access.size,
                            access.stash ? $sformatf(" stash %0d%s", access.target, access.stash_taken ? "" : " ignored") :
                                           "");
      end
      if (ar_done) begin
        automatic io_access_c access = accesses[ar_queue.pop_front()];
        access.accepted = cycle;
        access.all_in = cycle;
        if (access.supported) begin
          access.first_version = sph_model_io_read_begin(longint'(access.line));
          access.home_id = sph_home_io_begin(longint'(access.line), 0, 0);
        end
        r_wait[access.id].push_back(access.handle);
        if (trace) $display("%0d io   AR id %0d addr 0x%0h len %0d size %0d", cycle, access.id, access.addr,
                            access.len, access.size);
      end
      if (w_done) begin
        w_current.beats_done++;
        if (wlast_o != (w_beat == w_current.len)) $error("I/O master: WLAST wrong");
        w_beat++;
        if (w_beat > w_current.len) begin
          w_current.all_in = cycle;
          if (w_current.supported) begin
            w_current.model_handle = sph_model_io_write_begin(longint'(w_current.line), longint'(w_current.mask),
                                                              w_current.image);
            sph_home_io_data(longint'(w_current.line), w_current.home_id, w_current.model_handle);
            partial_writes[w_current.line].push_back('{mask: w_current.mask, stash_taken: w_current.stash_taken,
                                                        home_id: w_current.home_id});
          end
          void'(w_queue.pop_front());
          w_beat = 0;
        end
      end
      if (bvalid_i && b_wait.exists(int'(bid_i)) && b_wait[int'(bid_i)].size() != 0) begin
        home_answered(b_wait[int'(bid_i)][0]);
      end
      if (rvalid_i && r_wait.exists(int'(rid_i)) && r_wait[int'(rid_i)].size() != 0) begin
        home_answered(r_wait[int'(rid_i)][0]);
      end
      if (bvalid_i && bready_o) take_b();
      if (rvalid_i && rready_o) take_r();

      // Next transfers, each held until taken
      if (junk_i && !ar_valid_q) begin
        if (probe_write) present_aw();
        present_ar();
      end else begin
        if (!awvalid_o || aw_done) begin
          aw_valid_q <= 1'b0;
          if (aw_queue.size() != 0 && link_up_i) begin
            if (!chance(gap_pct)) present_aw();
          end
        end
        if (!arvalid_o || ar_done) begin
          ar_valid_q <= 1'b0;
          if (ar_queue.size() != 0 && link_up_i) begin
            if (!chance(gap_pct)) present_ar();
          end
        end
      end
      if (!wvalid_o || w_done) begin
        w_valid_q <= 1'b0;
        if (w_queue.size() != 0) begin
          if (!chance(gap_pct)) begin
            w_current = accesses[w_queue[0]];
            w_valid_q <= 1'b1;
            w_data_q <= w_current.wdata[w_beat];
            w_strb_q <= w_current.wstrb[w_beat];
            w_last_q <= w_beat == w_current.len;
          end
        end
      end
      bready_q <= 1'b0;
      rready_q <= 1'b0;
      if (!hold_b) bready_q <= chance(bready_pct);
      if (!hold_r) rready_q <= chance(rready_pct);

      // A CTRL write of this edge counts from the next AW on, as the bridge
      // takes the enable from the register
      if (sph_tb_top.apb_psel && sph_tb_top.apb_penable && sph_tb_top.apb_pwrite && sph_tb_top.apb_pready &&
          sph_tb_top.apb_paddr[APB_ADDR_W-1:2] == CTRL_OFFSET[APB_ADDR_W-1:2] && sph_tb_top.apb_pstrb[0]) begin
        stash_enable = sph_tb_top.apb_pwdata[STASH_EN_BIT];
      end
    end
  end

  // In the first cycle after reset the probes are offered straight from junk_i
  wire probe = junk_i && rst_ni && !ar_valid_q;

  logic [AXI_ADDR_W-1:0] probe_addr;

  always_comb probe_addr = AXI_ADDR_W'(probe_address());

  assign awvalid_o = aw_valid_q || (probe && probe_write);
  assign awid_o = aw_valid_q ? aw_id_q : '0;
  assign awaddr_o = aw_valid_q ? aw_addr_q : probe_addr + 16;
  assign awlen_o = aw_valid_q ? aw_len_q : 8'd0;
  assign awsize_o = aw_valid_q ? aw_size_q : 3'd3;
  assign awburst_o = aw_valid_q ? aw_burst_q : BURST_INCR;
  assign awuser_o = aw_valid_q ? aw_user_q : '0;
  assign arvalid_o = ar_valid_q || probe;
  assign arid_o = ar_valid_q ? ar_id_q : '0;
  assign araddr_o = ar_valid_q ? ar_addr_q : probe_addr;
  assign arlen_o = ar_valid_q ? ar_len_q : 8'd1;
  assign arsize_o = ar_valid_q ? ar_size_q : 3'd5;
  assign arburst_o = ar_valid_q ? ar_burst_q : BURST_INCR;
  assign wvalid_o = w_valid_q;
  assign wdata_o = w_data_q;
  assign wstrb_o = w_strb_q;
  assign wlast_o = w_valid_q && w_last_q;
  assign bready_o = bready_q;
  assign rready_o = rready_q;

endmodule
