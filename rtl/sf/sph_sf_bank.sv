// One snoop-filter bank: queues, one RAM per way, lookup, eviction update and repair
//
// Each cycle the bank does one RAM operation: an update write (eviction or
// victim invalidation), a completion write, an error replay or the read of the
// operation at its queue head, in that order. A read whose set shows any nonzero
// syndrome is replayed. The replay reads the set again, registers the
// syndromes, and evaluates the held RAM output corrected, writing back the
// repaired ways in the same cycle.
module sph_sf_bank
  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_sf_pkg::*;
#(
    parameter int unsigned BANK = 0,
    localparam int unsigned OP_COUNT_W = $clog2(OP_QUEUE_DEPTH + 1)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  slice_t                          slice_id_i,
    // Init sweep
    input  logic                            init_active_i,
    input  bank_set_t                       init_set_i,
    // Queue inputs: lane eviction, lane lookup, lookup again, victim read
    input  logic           [ OP_PUSHES-1:0] push_i,
    input  sf_op_t         [ OP_PUSHES-1:0] push_op_i,
    output logic           [OP_COUNT_W-1:0] op_count_o,
    input  logic                            wr_push_i,
    input  sf_write_t                       wr_i,
    output logic                            wr_full_o,
    // Result slot arbitration
    output logic                            lookup_req_o,
    output logic                            lookup_req_lane_o,
    input  logic                            lookup_grant_i,
    output logic                            replay_req_o,
    input  logic                            replay_grant_i,
    // Busy records
    output logic                            query_o,
    output bank_set_t                       query_set_o,
    input  way_mask_t                       busy_i,
    input  way_mask_t                       live_i,
    // Lookup result
    output logic                            rsp_valid_o,
    output sf_lookup_rsp_t                  rsp_o,
    output logic                            rsp_reserve_o,
    output logic                            rsp_hit_busy_o,
    output bank_set_t                       rsp_set_o,
    input  logic                            wake_i,
    input  logic                            wake_next_i,
    output logic                            evict_write_o,
    // Victim read done, in the cycle of its invalidating write
    output logic                            victim_done_o,
    output sf_victim_rsp_t                  victim_rsp_o,
    // Error events
    output logic                            proto_valid_o,
    output err_event_t                      proto_o,
    input  logic                            proto_pop_i,
    output logic                            ecc_valid_o,
    output err_event_t                      ecc_o,
    // The way of the event was retired by this read
    output logic                            ecc_retire_o,
    input  logic                            ecc_pop_i,
    // Error injection
    input  logic                            inj_valid_i,
    input  sf_inject_t                      inj_i,
    output logic                            inj_apply_o
);

  `include "sph_assert.svh"

  // Status outputs of the shared FIFOs are not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned ERR_COUNT_W = $clog2(ERR_QUEUE_DEPTH + 1);
  localparam int unsigned PUSH_INDEX_W = $clog2(OP_PUSHES);
  localparam int unsigned LANE_PUSHES = 2;
  localparam int unsigned LANE_LOOKUP_PUSH = 1;

  function automatic bank_set_t set_of(line_addr_t line);
    return line_bank_set(line);
  endfunction

  // Queues
  logic head_valid;
  sf_op_t head;
  logic head_bypass;
  logic [PUSH_INDEX_W-1:0] head_push_index;
  logic pop;

  sph_sf_queue #(
      .BYPASS_PUSHES(LANE_PUSHES)
  ) u_op_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .push_i           (push_i),
      .push_op_i        (push_op_i),
      .head_valid_o     (head_valid),
      .head_o           (head),
      .head_bypass_o    (head_bypass),
      .head_push_index_o(head_push_index),
      .pop_i            (pop),
      .count_o          (op_count_o)
  );

  logic wr_empty;
  logic wr_pop;
  // The queue keeps whole writes, of which the RAM needs line, way and directory
  /* verilator lint_off UNUSEDSIGNAL */
  sf_write_t wr_head;
  /* verilator lint_on UNUSEDSIGNAL */

  sph_fifo #(
      .WIDTH($bits(sf_write_t)),
      .DEPTH(WR_QUEUE_DEPTH)
  ) u_wr_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (wr_push_i),
      .data_i (wr_i),
      .full_o (wr_full_o),
      .pop_i  (wr_pop),
      .data_o (wr_head),
      .empty_o(wr_empty),
      .count_o()
  );

  logic   replay_push;
  logic   replay_pop;
  logic   replay_empty;
  sf_op_t replay_head;
  sf_op_t s3_op_q;

  sph_fifo #(
      .WIDTH($bits(sf_op_t)),
      .DEPTH(2)
  ) u_replay_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (replay_push),
      .data_i (s3_op_q),
      .full_o (),
      .pop_i  (replay_pop),
      .data_o (replay_head),
      .empty_o(replay_empty),
      .count_o()
  );

  // Pipeline state
  logic s3_valid_q;
  sf_pass_e s3_pass_q;
  logic s3_seen_q;
  syndrome_t [SF_WAYS-1:0] fix_tag_q;
  syndrome_t [SF_WAYS-1:0] fix_dir_q;

  logic s4_valid_q;
  logic s4_victim_q;
  hid_t s4_hid_q;
  line_addr_t s4_line_q;
  agent_t s4_agent_q;
  logic s4_hit_q;
  way_t s4_way_q;
  sf_dir_t s4_dir_q;
  logic s4_exempt_q;

  logic s5_valid_q;
  logic s5_victim_q;
  logic s5_write_q;
  hid_t s5_hid_q;
  bank_set_t s5_set_q;
  sf_tag_t s5_tag_q;
  way_t s5_way_q;
  sf_dir_t s5_dir_q;
  sf_dir_t s5_victim_dir_q;

  way_mask_t rotate_mask_q;
  sf_fault_e [SF_WAYS-1:0] fault_q;
  way_mask_t retire_q;
  sf_tag_t [SF_WAYS-1:0] fault_tag_q;
  bank_set_t fault_set_q;

  logic [ERR_COUNT_W-1:0] proto_count;

  // Issue
  logic frozen;
  logic port_free;
  logic evict_in_flight;
  logic fault_pending;
  logic replay_ready;
  logic replay_issue;
  logic write_issue;
  logic hazard;
  logic read_ready;
  logic read_issue;
  logic read_enable;
  bank_set_t read_set;

  assign frozen = s3_valid_q && s3_pass_q != PASS_NORMAL;
  assign port_free = !init_active_i && !s5_valid_q && !frozen;
  assign evict_in_flight = (s3_valid_q && s3_op_q.kind != OP_LOOKUP) || s4_valid_q || s5_valid_q;

  always_comb begin
    fault_pending = 1'b0;
    for (int w = 0; w < SF_WAYS; w++) begin
      if (fault_q[w] != FAULT_NONE) begin
        fault_pending = 1'b1;
      end
    end
  end

  // A replay is a lookup, so it also waits for the completion writes ahead of it
  assign replay_ready = port_free && wr_empty && !replay_empty && !evict_in_flight
      && !fault_pending;
  assign replay_req_o = replay_ready && replay_head.kind == OP_LOOKUP;
  assign replay_issue = replay_ready && (replay_head.kind != OP_LOOKUP || replay_grant_i);
  assign replay_pop = replay_issue;

  assign write_issue = port_free && !wr_empty;
  assign wr_pop = write_issue;

  // Same-set operations stay in order: the head waits for every earlier one still in the pipeline
  bank_set_t head_set;
  bank_set_t s3_set;
  bank_set_t s4_set;
  bank_set_t s5_set;

  assign head_set = set_of(head.line);
  assign s3_set = set_of(s3_op_q.line);
  assign s4_set = set_of(s4_line_q);
  assign s5_set = s5_set_q;
  assign hazard = (s3_valid_q && s3_set == head_set) || (s4_valid_q && s4_set == head_set)
      || (s5_valid_q && s5_set == head_set);

  assign read_ready = port_free && wr_empty && replay_empty && head_valid && !hazard;
  assign lookup_req_o = read_ready && head.kind == OP_LOOKUP;
  assign lookup_req_lane_o = lookup_req_o && head_bypass
      && head_push_index == PUSH_INDEX_W'(LANE_LOOKUP_PUSH);
  assign read_issue = (head.kind == OP_LOOKUP) ? (lookup_req_o && lookup_grant_i)
      : (read_ready && int'(proto_count) <= int'(ERR_QUEUE_DEPTH) - 3);
  assign pop = read_issue;

  assign read_enable = read_issue || replay_issue;
  assign read_set = replay_ready ? set_of(replay_head.line) : head_set;

  // The busy masks are sampled for the read candidate in every cycle that can
  // issue, like s3_op_q, so the result-slot grant stays out of their enables
  assign query_o = !frozen;
  assign query_set_o = read_set;

  // Set evaluation
  sf_word_t [SF_WAYS-1:0] ram_rdata;
  syndrome_t [SF_WAYS-1:0] tag_syndrome;
  syndrome_t [SF_WAYS-1:0] dir_syndrome;
  logic syndrome_any;
  sf_fault_e [SF_WAYS-1:0] fault;
  logic hit;
  way_t hit_way;
  sf_tag_t [SF_WAYS-1:0] fixed_tag;
  logic named_match;
  sf_dir_t named_dir;
  sf_dir_t hit_dir;
  logic hit_busy;
  way_t victim_way;
  sf_entry_t victim;
  logic retired_in_set;
  logic shared_all_in_set;
  way_t result_way;
  logic need_victim;
  logic park;
  logic recover;
  logic stash_way;
  way_mask_t repair;
  sf_word_t [SF_WAYS-1:0] repair_word;
  logic correct;

  assign correct = s3_pass_q == PASS_CORRECT;

  sph_sf_lookup u_lookup (
      .words_i            (ram_rdata),
      .fix_tag_i          (fix_tag_q),
      .fix_dir_i          (fix_dir_q),
      .busy_i             (busy_i),
      .live_i             (live_i),
      .line_i             (s3_op_q.line),
      .named_way_i        (s3_op_q.way),
      .alloc_i            (s3_op_q.alloc),
      .stash_i            (s3_op_q.stash),
      .rotate_mask_i      (rotate_mask_q),
      .tag_syndrome_o     (tag_syndrome),
      .dir_syndrome_o     (dir_syndrome),
      .syndrome_any_o     (syndrome_any),
      .fault_o            (fault),
      .hit_o              (hit),
      .hit_way_o          (hit_way),
      .hit_dir_o          (hit_dir),
      .hit_busy_o         (hit_busy),
      .victim_way_o       (victim_way),
      .victim_o           (victim),
      .retired_in_set_o   (retired_in_set),
      .shared_all_in_set_o(shared_all_in_set),
      .way_o              (result_way),
      .reserve_o          (rsp_reserve_o),
      .need_victim_o      (need_victim),
      .park_o             (park),
      .recover_o          (recover),
      .stash_way_o        (stash_way),
      .repair_o           (repair),
      .repair_word_o      (repair_word),
      .fixed_tag_o        (fixed_tag),
      .named_match_o      (named_match),
      .named_dir_o        (named_dir)
  );

  logic s3_done;
  logic s3_lookup_done;
  logic s3_update_done;
  logic s3_victim;
  logic correct_done;

  assign replay_push = s3_valid_q && s3_pass_q == PASS_NORMAL && syndrome_any;
  assign s3_done = s3_valid_q && (correct || (s3_pass_q == PASS_NORMAL && !syndrome_any));

  assign s3_lookup_done = s3_done && s3_op_q.kind == OP_LOOKUP;
  assign s3_update_done = s3_done && s3_op_q.kind != OP_LOOKUP;
  assign s3_victim = s3_op_q.kind == OP_VICTIM;

  // The correcting pass always completes, so its repair writes and fault load
  // take the pass alone. s3_done also carries the syndrome tree of every way,
  // which would put a path from each way's RAM output to the port controls,
  // write data and injection match of all the others.
  assign correct_done = s3_valid_q && correct;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_pass_q  <= PASS_NORMAL;
      s3_seen_q  <= 1'b0;
    end else if (read_issue) begin
      s3_valid_q <= 1'b1;
      s3_pass_q  <= PASS_NORMAL;
      s3_seen_q  <= wake_i;
    end else if (replay_issue) begin
      s3_valid_q <= 1'b1;
      s3_pass_q  <= PASS_CAPTURE;
      s3_seen_q  <= wake_i;
    end else if (s3_valid_q && s3_pass_q == PASS_CAPTURE) begin
      s3_pass_q <= PASS_CORRECT;
      s3_seen_q <= s3_seen_q || wake_i;
    end else begin
      s3_valid_q <= 1'b0;
      s3_pass_q  <= PASS_NORMAL;
    end
  end

  // The operation is taken from the read candidate in every cycle that can
  // issue, so its load does not wait for the result-slot grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_op_q <= '0;
    end else if (!frozen) begin
      s3_op_q <= replay_ready ? replay_head : head;
    end
  end

  // Syndromes of the capture pass, zero outside the correcting pass. Clearing
  // them spares the data path a raw-or-corrected select on a wide fan-out.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fix_tag_q <= '0;
      fix_dir_q <= '0;
    end else if (s3_valid_q && s3_pass_q == PASS_CAPTURE) begin
      fix_tag_q <= tag_syndrome;
      fix_dir_q <= dir_syndrome;
    end else begin
      fix_tag_q <= '0;
      fix_dir_q <= '0;
    end
  end

  // Lookup result. The directory field is zero on a miss.
  assign rsp_o = '{
          hid: s3_op_q.hid,
          set: line_index(s3_op_q.line),
          hit: hit,
          way: result_way,
          dir: hit_dir,
          need_victim: need_victim,
          victim: need_victim ? victim : '0,
          park: park,
          wake_seen: s3_seen_q || wake_i || wake_next_i,
          recover: recover,
          stash_way: stash_way
      };

  assign rsp_valid_o = s3_lookup_done;
  assign rsp_hit_busy_o = hit && hit_busy;
  assign rsp_set_o = s3_set;

  // Rotating pointer, kept as the mask of the ways above the last victim
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotate_mask_q <= '1;
    end else if (s3_lookup_done && rsp_o.need_victim) begin
      rotate_mask_q <= ~((way_mask_t'(1) << victim_way) | ((way_mask_t'(1) << victim_way) - 1'b1));
    end
  end

  // Eviction and victim updates
  sf_drop_t s4_drop;
  logic proto_push;

  assign s4_drop = dir_drop(s4_dir_q, s4_agent_q);
  assign proto_push = s4_valid_q && !s4_victim_q && !s4_exempt_q && !(s4_hit_q && s4_drop.listed);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s4_victim_q <= 1'b0;
      s4_hid_q <= '0;
      s4_line_q <= '0;
      s4_agent_q <= '0;
      s4_hit_q <= 1'b0;
      s4_way_q <= '0;
      s4_dir_q <= '0;
      s4_exempt_q <= 1'b0;
      s5_valid_q <= 1'b0;
      s5_victim_q <= 1'b0;
      s5_write_q <= 1'b0;
      s5_hid_q <= '0;
      s5_set_q <= '0;
      s5_tag_q <= '0;
      s5_way_q <= '0;
      s5_dir_q <= '0;
      s5_victim_dir_q <= '0;
    end else begin
      s4_valid_q <= s3_update_done;
      if (s3_update_done) begin
        s4_victim_q <= s3_victim;
        s4_hid_q <= s3_op_q.hid;
        s4_line_q <= s3_op_q.line;
        s4_agent_q <= s3_op_q.agent;
        s4_hit_q <= s3_victim ? named_match : hit;
        s4_way_q <= s3_victim ? s3_op_q.way : hit_way;
        s4_dir_q <= s3_victim ? named_dir : hit_dir;
        s4_exempt_q <= retired_in_set || shared_all_in_set;
      end

      // A victim read always passes through, so that it answers even when
      // it writes nothing
      s5_valid_q <= s4_valid_q && (s4_hit_q || s4_victim_q);
      if (s4_valid_q) begin
        s5_victim_q <= s4_victim_q;
        s5_write_q <= s4_hit_q;
        s5_hid_q <= s4_hid_q;
        s5_set_q <= s4_set;
        s5_tag_q <= s4_victim_q ? '0 : line_tag(s4_line_q);
        s5_way_q <= s4_way_q;
        s5_dir_q <= s4_victim_q ? '0 : s4_drop.dir;
        s5_victim_dir_q <= s4_hit_q ? s4_dir_q : '0;
      end
    end
  end

  assign evict_write_o = s5_valid_q && s5_write_q && !s5_victim_q;
  assign victim_done_o = s5_valid_q && s5_victim_q;
  assign victim_rsp_o  = '{hid: s5_hid_q, valid: s5_write_q, dir: s5_victim_dir_q};

  // Protocol errors of evictions
  logic proto_empty;
  err_event_t proto_event;

  assign proto_event = '{
          class_: ERR_PROTOCOL,
          set: line_index(s4_line_q),
          way: '0,
          line: s4_line_q,
          agent: s4_agent_q
      };

  sph_fifo #(
      .WIDTH($bits(err_event_t)),
      .DEPTH(ERR_QUEUE_DEPTH)
  ) u_proto_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (proto_push),
      .data_i (proto_event),
      .full_o (),
      .pop_i  (proto_pop_i),
      .data_o (proto_o),
      .empty_o(proto_empty),
      .count_o(proto_count)
  );

  assign proto_valid_o = !proto_empty;

  // ECC events, one way at a time
  way_t fault_way;
  err_class_e fault_class;

  always_comb begin
    fault_way = '0;
    for (int w = SF_WAYS - 1; w >= 0; w--) begin
      if (fault_q[w] != FAULT_NONE) begin
        fault_way = way_t'(w);
      end
    end
  end

  always_comb begin
    unique case (fault_q[fault_way])
      FAULT_TAG_DOUBLE: fault_class = ERR_SF_TAG_DOUBLE;
      FAULT_DIR_DOUBLE: fault_class = ERR_SF_DIR_DOUBLE;
      default: fault_class = ERR_SF_SINGLE;
    endcase
  end

  // The record names the faulty way's own line, which is unknown after a tag
  // double error
  sf_index_t fault_index;
  sf_tag_t fault_tag;
  line_addr_t fault_line;

  assign fault_index = {fault_set_q, bank_t'(BANK)};

  always_comb begin
    fault_tag = '0;
    for (int w = 0; w < SF_WAYS; w++) begin
      if (fault_way == way_t'(w)) begin
        fault_tag = fault_tag_q[w];
      end
    end
    fault_line = {fault_tag, fault_index, slice_id_i};
    if (fault_class == ERR_SF_TAG_DOUBLE) begin
      fault_line = '0;
    end
  end

  assign ecc_valid_o = fault_pending;
  assign ecc_o = '{
          class_: fault_class,
          set: fault_index,
          way: fault_way,
          line: fault_line,
          agent: '0
      };
  assign ecc_retire_o = retire_q[fault_way];

  // A lost tag retires the way only where the repair writes it
  way_mask_t retire_d;

  always_comb begin
    for (int w = 0; w < SF_WAYS; w++) begin
      retire_d[w] = fault[w] == FAULT_TAG_DOUBLE && repair[w];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '{default: FAULT_NONE};
      retire_q <= '0;
      fault_tag_q <= '0;
      fault_set_q <= '0;
    end else if (correct_done) begin
      fault_q <= fault;
      retire_q <= retire_d;
      fault_tag_q <= fixed_tag;
      fault_set_q <= s3_set;
    end else if (ecc_pop_i) begin
      fault_q[fault_way]  <= FAULT_NONE;
      retire_q[fault_way] <= 1'b0;
    end
  end

  // RAM ports
  logic write_active;
  bank_set_t write_set;
  way_mask_t write_ways;
  sf_tag_t write_tag;
  sf_dir_t write_dir;
  sf_word_t write_word;
  way_mask_t repair_ways;
  bank_set_t ram_addr;
  bank_set_t write_addr;
  logic writing;
  logic inj_match;

  always_comb begin
    write_active = 1'b1;
    write_set = init_set_i;
    write_ways = '1;
    write_tag = '0;
    write_dir = '0;
    if (init_active_i) begin
      write_ways = '1;
    end else if (s5_valid_q && s5_write_q) begin
      write_set  = s5_set;
      write_ways = way_mask_t'(1) << s5_way_q;
      write_tag  = s5_tag_q;
      write_dir  = s5_dir_q;
    end else if (write_issue) begin
      write_set  = set_of(wr_head.line);
      write_ways = way_mask_t'(1) << wr_head.way;
      write_tag  = line_tag(wr_head.line);
      write_dir  = wr_head.dir;
    end else begin
      write_active = 1'b0;
      write_ways   = '0;
    end
  end

  sph_sf_word_enc u_write_enc (
      .tag_i (write_tag),
      .dir_i (write_dir),
      .word_o(write_word)
  );

  assign repair_ways = correct_done ? repair : '0;
  // The write side never depends on the lane inputs or the result-slot grant,
  // so a read takes the address of its candidate whenever nothing is written
  assign writing = write_active || repair_ways != '0;
  assign ram_addr = writing ? write_addr : read_set;
  assign write_addr = (repair_ways != '0) ? s3_set : write_set;
  // Injection goes into any write but the init sweep, and only into code word bits
  localparam sf_word_t InjectMask = {COLUMN_W'({DIR_CODE_W{1'b1}}), COLUMN_W'({TAG_CODE_W{1'b1}})};

  assign inj_match = inj_valid_i && !init_active_i && writing
      && inj_i.set == {write_addr, bank_t'(BANK)};
  assign inj_apply_o = inj_match && (write_ways[inj_i.way] || repair_ways[inj_i.way]);

  for (genvar w = 0; w < SF_WAYS; w++) begin : g_way
    logic ram_req;
    logic ram_we;
    sf_word_t ram_wdata;
    sf_word_t flip;

    assign flip = (inj_match && inj_i.way == way_t'(w)) ? (inj_i.flip & InjectMask) : '0;
    assign ram_req = read_enable || write_ways[w] || repair_ways[w];
    assign ram_we = writing;
    assign ram_wdata = (repair_ways[w] ? repair_word[w] : write_word) ^ flip;

    sph_ram_sp #(
        .WIDTH(ENTRY_W),
        .DEPTH(SF_BANK_SETS)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata[w])
    );
  end

  /* verilator lint_on PINCONNECTEMPTY */

  // Assertions
  `SPH_ASSERT(one_port_user_a, $onehot0({read_enable, write_active, repair_ways != '0}), clk_i,
              rst_ni)
  `SPH_ASSERT(no_read_in_init_a, !(init_active_i && read_enable), clk_i, rst_ni)
  `SPH_ASSERT(read_address_a, !read_enable || ram_addr == read_set, clk_i, rst_ni)
  // Evictions issue only while the queue has room for those in flight
  `SPH_ASSERT(proto_no_overflow_a, !(proto_push && int'(proto_count) == ERR_QUEUE_DEPTH), clk_i,
              rst_ni)
  `SPH_ASSERT(fault_load_when_clear_a, !correct_done || !fault_pending, clk_i, rst_ni)
  // Replays, and with them every correcting pass, wait while an event is held
  `SPH_ASSERT(no_replay_while_faulty_a, replay_issue |-> !fault_pending, clk_i, rst_ni)
  `SPH_ASSERT(no_fix_outside_correct_a, correct || (fix_tag_q == '0 && fix_dir_q == '0), clk_i,
              rst_ni)
  `SPH_ASSERT(no_write_in_freeze_a, !(frozen && (write_issue || s5_valid_q)), clk_i, rst_ni)
  `SPH_ASSERT(result_known_a, !rsp_valid_o || !$isunknown(rsp_o), clk_i, rst_ni)
  `SPH_ASSERT(stash_never_waits_a,
              !(rsp_valid_o && s3_op_q.stash) || !(rsp_o.park || rsp_o.need_victim), clk_i, rst_ni)
  `SPH_ASSERT(no_inject_in_init_a, !(init_active_i && inj_apply_o), clk_i, rst_ni)
  // verilog_format: off
  `SPH_ASSERT(victim_reads_reserved_way_a,
              !(s3_update_done && s3_victim) || busy_i[s3_op_q.way], clk_i, rst_ni)
  // verilog_format: on

  for (genvar w = 0; w < SF_WAYS; w++) begin : g_retire_check
    `SPH_ASSERT(retire_is_tag_double_a, !retire_q[w] || fault_q[w] == FAULT_TAG_DOUBLE, clk_i,
                rst_ni)
  end

endmodule
