// AXI4 memory behind the home's m_axi port
module sph_tb_mem
  import sph_pkg::*;
  import sph_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [AXI_ID_W-1:0]   awid_i,
    input  logic [AXI_ADDR_W-1:0] awaddr_i,
    input  logic [7:0]            awlen_i,
    input  logic [2:0]            awsize_i,
    input  logic [1:0]            awburst_i,
    input  logic                  awvalid_i,
    output logic                  awready_o,
    input  logic [AXI_DATA_W-1:0] wdata_i,
    input  logic [AXI_STRB_W-1:0] wstrb_i,
    input  logic                  wlast_i,
    input  logic                  wvalid_i,
    output logic                  wready_o,
    output logic [AXI_ID_W-1:0]   bid_o,
    output logic [1:0]            bresp_o,
    output logic                  bvalid_o,
    input  logic                  bready_i,
    input  logic [AXI_ID_W-1:0]   arid_i,
    input  logic [AXI_ADDR_W-1:0] araddr_i,
    input  logic [7:0]            arlen_i,
    input  logic [2:0]            arsize_i,
    input  logic [1:0]            arburst_i,
    input  logic                  arvalid_i,
    output logic                  arready_o,
    output logic [AXI_ID_W-1:0]   rid_o,
    output logic [AXI_DATA_W-1:0] rdata_o,
    output logic [1:0]            rresp_o,
    output logic                  rlast_o,
    output logic                  rvalid_o,
    input  logic                  rready_i
);

  localparam int unsigned LINE_BITS = AXI_DATA_W * BEATS_PER_LINE;
  localparam int unsigned MAX_READS = 64;
  localparam int unsigned MAX_WRITES = 16;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef logic [LINE_BITS-1:0] line_data_t;

  typedef struct {
    int unsigned id;
    longint      line;
    longint      due;
    line_data_t  data;
    int unsigned beat;
    logic [1:0]  resp;
  } read_t;

  typedef struct {
    int unsigned id;
    longint      line;
  } write_addr_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } write_beat_t;

  typedef struct {
    int unsigned id;
    longint      line;
    longint      due;
    logic [1:0]  resp;
  } write_rsp_t;

  mem_knobs_t knobs = mem_default_knobs();

  // Test hooks: extra cycles before every write response, AW or AR held off,
  // idle cycles between the beats of a read, and writes that must not come
  int unsigned write_extra = 0;
  bit          aw_hold = 1'b0;
  bit          ar_hold = 1'b0;
  int unsigned read_beat_gap = 0;
  bit          writes_refused = 1'b0;

  line_data_t  store[longint];
  int unsigned extra_latency[longint];
  bit          error_lines[longint];
  read_t       reads[$];
  write_addr_t write_addrs[$];
  write_beat_t write_beats[$];
  write_rsp_t  write_rsps[$];
  int          writes_open[longint];
  longint      cycle;

  // Dirty data the slice took in, per line, in the order it arrived. Memory
  // writes of a line must follow that order and may skip superseded versions.
  longint      accepted[longint][$];
  bit          order_check = 1'b1;
  longint      last_b_cycle[longint];

  bit  trace = 1'b0;
  int  r_index;
  int  b_index;

  // Statistics for tests
  int unsigned reads_accepted;
  int unsigned writes_accepted;
  int unsigned read_errors_sent;
  int unsigned write_errors_sent;

  // Error responses: the share of them that are DECERR, and the lines they
  // answered, in the order the last read beat or the write response left
  int unsigned decerr_pct = 0;
  longint      read_error_lines[$];
  longint      write_error_lines[$];
  longint      last_ar_cycle;
  longint      last_ar_line;

  // Previous cycle, for handshake checks
  logic                  ar_wait_q;
  logic [AXI_ID_W-1:0]   ar_id_q;
  logic [AXI_ADDR_W-1:0] ar_addr_q;
  logic                  aw_wait_q;
  logic [AXI_ID_W-1:0]   aw_id_q;
  logic [AXI_ADDR_W-1:0] aw_addr_q;
  logic                  w_wait_q;
  logic [AXI_DATA_W-1:0] w_data_q;
  logic [AXI_STRB_W-1:0] w_strb_q;
  logic                  w_last_q;

  function automatic void configure(mem_knobs_t new_knobs);
    knobs = new_knobs;
  endfunction

  function automatic void slow_line(longint line, int unsigned cycles);
    extra_latency[line] = cycles;
  endfunction

  function automatic void error_line(longint line, bit enable);
    if (enable) error_lines[line] = 1'b1;
    else if (error_lines.exists(line)) error_lines.delete(line);
  endfunction

  function automatic logic [1:0] error_response();
    return chance(decerr_pct) ? RESP_DECERR : RESP_SLVERR;
  endfunction

  function automatic void clear_error_record();
    read_error_lines.delete();
    write_error_lines.delete();
  endfunction

  function automatic void note_accepted(longint line, longint version);
    accepted[line].push_back(version);
  endfunction

  function automatic void check_write_order(longint line, longint version);
    if (!order_check) return;
    if (accepted.exists(line)) begin
      foreach (accepted[line][i]) begin
        if (accepted[line][i] == version) begin
          for (int k = 0; k <= i; k++) void'(accepted[line].pop_front());
          return;
        end
      end
    end
    $error("memory: write of line 0x%0h with version %0d, which the slice did not take in after the last written one",
           line, version);
  endfunction

  function automatic bit idle();
    return reads.size() == 0 && write_addrs.size() == 0 && write_beats.size() == 0 &&
        write_rsps.size() == 0;
  endfunction

  function automatic line_data_t initial_line(longint line);
    line_data_t data;
    for (int b = 0; b < int'(BEATS_PER_LINE); b++) begin
      data[b*AXI_DATA_W+:AXI_DATA_W] = sph_tb_agent_pkg::pattern_beat(line, 0, b);
    end
    return data;
  endfunction

  function automatic line_data_t read_line(longint line);
    if (store.exists(line)) return store[line];
    return initial_line(line);
  endfunction

  function automatic int unsigned latency(longint line);
    int unsigned cycles;
    if (knobs.fixed) cycles = knobs.fixed_latency;
    else cycles = urange(knobs.latency_min, knobs.latency_max);
    if (extra_latency.exists(line)) cycles += extra_latency[line];
    return cycles < 1 ? 1 : cycles;
  endfunction

  // Read data that memory could send now
  function automatic bit read_due();
    foreach (reads[i]) begin
      if (reads[i].due <= cycle) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Memory keeps what was written to it across a reset of the slice
  function automatic void reset_state();
    reads.delete();
    write_addrs.delete();
    write_beats.delete();
    write_rsps.delete();
    writes_open.delete();
    r_index = -1;
    b_index = -1;
    ar_wait_q = 1'b0;
    aw_wait_q = 1'b0;
    w_wait_q = 1'b0;
  endfunction

  // Oldest due entry of a random ID; entries of one ID stay in order
  function automatic int pick_read();
    int chosen = -1;
    int seen = 0;
    bit id_seen[int unsigned];
    foreach (reads[i]) begin
      if (!id_seen.exists(reads[i].id)) begin
        id_seen[reads[i].id] = 1'b1;
        if (reads[i].due <= cycle) begin
          seen++;
          if (($urandom % seen) == 0) chosen = i;
        end
      end
    end
    return chosen;
  endfunction

  function automatic int pick_write_rsp();
    int chosen = -1;
    int seen = 0;
    bit id_seen[int unsigned];
    foreach (write_rsps[i]) begin
      if (!id_seen.exists(write_rsps[i].id)) begin
        id_seen[write_rsps[i].id] = 1'b1;
        if (write_rsps[i].due <= cycle) begin
          seen++;
          if (($urandom % seen) == 0) chosen = i;
        end
      end
    end
    return chosen;
  endfunction

  initial begin
    trace = $test$plusargs("TRACE");
    reset_state();
    cycle = 0;
    reads_accepted = 0;
    writes_accepted = 0;
    read_errors_sent = 0;
    write_errors_sent = 0;
    last_ar_cycle = -1;
    last_ar_line = -1;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_state();
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      arready_o <= 1'b0;
      rvalid_o <= 1'b0;
      bvalid_o <= 1'b0;
    end else begin
      longint line;
      read_t read;
      write_rsp_t rsp;
      write_addr_t address;
      line_data_t data;
      bit r_done;

      cycle++;

      // Master handshake rules: valid holds until ready, payload stable
      if (ar_wait_q && (!arvalid_i || arid_i != ar_id_q || araddr_i != ar_addr_q)) begin
        $error("memory: AR dropped or changed before ARREADY");
      end
      if (aw_wait_q && (!awvalid_i || awid_i != aw_id_q || awaddr_i != aw_addr_q)) begin
        $error("memory: AW dropped or changed before AWREADY");
      end
      if (w_wait_q && (!wvalid_i || wdata_i != w_data_q || wstrb_i != w_strb_q || wlast_i != w_last_q)) begin
        $error("memory: W dropped or changed before WREADY");
      end
      ar_wait_q <= arvalid_i && !arready_o;
      ar_id_q <= arid_i;
      ar_addr_q <= araddr_i;
      aw_wait_q <= awvalid_i && !awready_o;
      aw_id_q <= awid_i;
      aw_addr_q <= awaddr_i;
      w_wait_q <= wvalid_i && !wready_o;
      w_data_q <= wdata_i;
      w_strb_q <= wstrb_i;
      w_last_q <= wlast_i;
      if ($isunknown({arvalid_i, awvalid_i, wvalid_i, rready_i, bready_i})) begin
        $error("memory: unknown AXI control signal out of reset");
      end

      // A read may start once its line's write response is taken, in that cycle at the earliest
      if (arvalid_i && !ar_wait_q) begin
        line = longint'(araddr_i >> LINE_OFFSET_W);
        if (writes_open.exists(line) &&
            !(bvalid_o && bready_i && write_rsps[b_index].line == line)) begin
          $error("memory: read of line 0x%0h started while its write is outstanding", line);
        end
      end

      // Read address
      if (arvalid_i && arready_o) begin
        line = longint'(araddr_i >> LINE_OFFSET_W);
        if (araddr_i[LINE_OFFSET_W-1:0] != '0 || arlen_i != 8'(BEATS_PER_LINE - 1) ||
            arsize_i != 3'd5 || arburst_i != 2'b01) begin
          $error("memory: read of 0x%0h with len %0d size %0d burst %0d, expected one aligned line",
                 araddr_i, arlen_i, arsize_i, arburst_i);
        end
        if (reads.size() >= MAX_READS) $error("memory: more than %0d reads outstanding", MAX_READS);
        read.id = int'(arid_i);
        read.line = line;
        read.due = cycle - 1 + longint'(latency(line));
        read.data = read_line(line);
        read.beat = 0;
        read.resp = RESP_OKAY;
        if (chance(knobs.read_error_pct) || error_lines.exists(line)) read.resp = error_response();
        if (trace) $display("%0d arh  id %0d line 0x%0h", cycle - 1, arid_i, line);
        reads.push_back(read);
        reads_accepted++;
        last_ar_cycle = cycle - 1;
        last_ar_line = line;
      end

      // Write address and data
      if (awvalid_i && awready_o) begin
        line = longint'(awaddr_i >> LINE_OFFSET_W);
        if (awaddr_i[LINE_OFFSET_W-1:0] != '0 || awlen_i != 8'(BEATS_PER_LINE - 1) ||
            awsize_i != 3'd5 || awburst_i != 2'b01) begin
          $error("memory: write of 0x%0h with len %0d size %0d burst %0d, expected one aligned line",
                 awaddr_i, awlen_i, awsize_i, awburst_i);
        end
        if (writes_refused) $error("memory: write of line 0x%0h while none may come", line);
        if (writes_open.exists(line)) begin
          $error("memory: second write of line 0x%0h while the first is outstanding", line);
        end
        if (trace) $display("%0d aw   id %0d line 0x%0h", cycle - 1, awid_i, line);
        address.id = int'(awid_i);
        address.line = line;
        write_addrs.push_back(address);
        writes_open[line] = 1;
        writes_accepted++;
        if (writes_open.num() > MAX_WRITES) $error("memory: more than %0d writes outstanding", MAX_WRITES);
      end
      if (wvalid_i && wready_o) begin
        write_beats.push_back('{data: wdata_i, strb: wstrb_i, last: wlast_i});
      end

      // A write completes once all its beats are in
      while (write_addrs.size() != 0 && write_beats.size() >= int'(BEATS_PER_LINE)) begin
        address = write_addrs.pop_front();
        data = read_line(address.line);
        for (int b = 0; b < int'(BEATS_PER_LINE); b++) begin
          write_beat_t beat;
          beat = write_beats.pop_front();
          if (beat.last != (b == int'(BEATS_PER_LINE) - 1)) begin
            $error("memory: WLAST wrong on beat %0d of line 0x%0h", b, address.line);
          end
          for (int k = 0; k < int'(AXI_STRB_W); k++) begin
            if (beat.strb[k]) data[b*AXI_DATA_W+k*8+:8] = beat.data[k*8+:8];
          end
        end
        store[address.line] = data;
        check_write_order(address.line, longint'(data[63:0]));
        sph_tb_agent_pkg::sph_model_mem_line(address.line, data);
        rsp.id = address.id;
        rsp.line = address.line;
        rsp.due = cycle - 1 + longint'(latency(address.line)) + longint'(write_extra);
        rsp.resp = RESP_OKAY;
        if (chance(knobs.write_error_pct) || error_lines.exists(address.line)) rsp.resp = error_response();
        write_rsps.push_back(rsp);
      end

      // Read data, interleaved across IDs beat by beat
      r_done = rvalid_o && rready_i;
      if (r_done) begin
        reads[r_index].beat++;
        if (reads[r_index].beat == BEATS_PER_LINE) begin
          if (reads[r_index].resp != RESP_OKAY) begin
            read_errors_sent++;
            read_error_lines.push_back(reads[r_index].line);
          end
          reads.delete(r_index);
        end else if (read_beat_gap != 0) begin
          reads[r_index].due = cycle + longint'(read_beat_gap);
        end
        r_index = -1;
      end
      if (!rvalid_o || r_done) begin
        rvalid_o <= 1'b0;
        if (chance(knobs.fixed ? 100 : knobs.valid_pct)) begin
          r_index = pick_read();
          if (r_index >= 0) begin
            rvalid_o <= 1'b1;
            rid_o <= AXI_ID_W'(reads[r_index].id);
            rdata_o <= reads[r_index].data[reads[r_index].beat*AXI_DATA_W+:AXI_DATA_W];
            rresp_o <= reads[r_index].resp;
            rlast_o <= reads[r_index].beat == BEATS_PER_LINE - 1;
          end
        end
      end

      // Write responses
      if (bvalid_o && bready_i) begin
        if (trace) $display("%0d b    id %0d line 0x%0h", cycle - 1, bid_o, write_rsps[b_index].line);
        if (write_rsps[b_index].resp != RESP_OKAY) begin
          write_errors_sent++;
          write_error_lines.push_back(write_rsps[b_index].line);
        end
        writes_open.delete(write_rsps[b_index].line);
        last_b_cycle[write_rsps[b_index].line] = cycle - 1;
        write_rsps.delete(b_index);
        b_index = -1;
        bvalid_o <= 1'b0;
      end
      if (b_index < 0) begin
        bvalid_o <= 1'b0;
        if (chance(knobs.fixed ? 100 : knobs.valid_pct)) begin
          b_index = pick_write_rsp();
          if (b_index >= 0) begin
            bvalid_o <= 1'b1;
            bid_o <= AXI_ID_W'(write_rsps[b_index].id);
            bresp_o <= write_rsps[b_index].resp;
          end
        end
      end

      arready_o <= 1'b0;
      awready_o <= 1'b0;
      if (!ar_hold) arready_o <= chance(knobs.fixed ? 100 : knobs.ready_pct);
      if (!aw_hold) awready_o <= chance(knobs.fixed ? 100 : knobs.ready_pct);
      wready_o <= chance(knobs.fixed ? 100 : knobs.ready_pct);
    end
  end

endmodule
