// Shared types of the home slice, derived from the build's sph_cfg_pkg
package sph_pkg;

  import sph_cfg_pkg::*;

  // Sizes
  localparam int unsigned ADDR_W = 48;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = ADDR_W - LINE_OFFSET_W;
  localparam int unsigned DATA_W = 256;
  localparam int unsigned BEATS_PER_LINE = 2;
  localparam int unsigned TXN_W = 8;

  localparam int unsigned AGENT_W = $clog2(NUM_AGENTS);
  localparam int unsigned AGENT_CNT_W = $clog2(NUM_AGENTS + 1);
  localparam int unsigned TRACKER_W = $clog2(NUM_TRACKERS);
  localparam int unsigned NUM_BI_SLOTS = 4;
  localparam int unsigned SLOT_W = $clog2(NUM_BI_SLOTS);
  // A refused claim takes the hazard unit's R port after this many cycles
  localparam int unsigned CLAIM_PRIORITY_CYCLES = 8;
  localparam int unsigned DONE_ACK_W = $clog2(NUM_DONE_ACKS);

  // Home ids: trackers first, then back-invalidation slots, then done-ack entries
  localparam int unsigned SLOT_HID_BASE = NUM_TRACKERS;
  localparam int unsigned DONE_ACK_HID_BASE = NUM_TRACKERS + NUM_BI_SLOTS;
  localparam int unsigned NUM_HOME_IDS = NUM_TRACKERS + NUM_BI_SLOTS + NUM_DONE_ACKS;
  localparam int unsigned HID_W = $clog2(NUM_HOME_IDS);

  localparam int unsigned SF_SETS = 4096;
  localparam int unsigned SF_INDEX_W = 12;
  localparam int unsigned SF_LINE_W = LINE_ADDR_W - SLICE_BITS;
  localparam int unsigned SF_TAG_W = SF_LINE_W - SF_INDEX_W;
  localparam int unsigned WAY_W = $clog2(SF_WAYS);
  localparam int unsigned BANK_W = $clog2(SF_BANKS);
  localparam int unsigned SF_BANK_SETS = SF_SETS / SF_BANKS;
  localparam int unsigned BANK_SET_W = $clog2(SF_BANK_SETS);

  localparam int unsigned WB_W = $clog2(WB_ENTRIES);
  localparam int unsigned WB_AXI_WRITES = 16;

  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXI_ADDR_W = ADDR_W;
  localparam int unsigned AXI_DATA_W = DATA_W;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned IO_ID_W = 6;
  // I/O bridge transactions in flight; each is named by its index in trk_req_t.txn
  localparam int unsigned IO_TXNS = 4;
  localparam int unsigned IO_TXN_W = $clog2(IO_TXNS);
  // I/O write user field: a stash hint with its target agent
  localparam int unsigned STASH_TARGET_W = 5;
  localparam int unsigned IO_USER_W = STASH_TARGET_W + 1;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Inbound link buffers, in flits; the home returns this many credits after link-up
  localparam int unsigned REQ_LINK_DEPTH = 8;
  localparam int unsigned RSP_LINK_DEPTH = 8;
  localparam int unsigned DAT_LINK_DEPTH = 8;
  localparam int unsigned CREDIT_W = 5;

  // Directory field
  localparam int unsigned MAX_POINTERS = 4;
  localparam int unsigned PTR_NUM_W = 3;
  localparam int unsigned POINTER_FIELD_W = PTR_NUM_W + MAX_POINTERS * AGENT_W;
  // Wide enough for either layout, so that both codec branches elaborate in each build
  localparam int unsigned SHARER_FIELD_W =
      (SF_POINTER_MODE || POINTER_FIELD_W > NUM_AGENTS) ? POINTER_FIELD_W : NUM_AGENTS;

  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [AGENT_W-1:0] agent_t;
  typedef logic [AGENT_CNT_W-1:0] agent_cnt_t;
  typedef logic [NUM_AGENTS-1:0] agent_vec_t;
  typedef logic [TXN_W-1:0] txn_t;
  typedef logic [TRACKER_W-1:0] tracker_t;
  typedef logic [HID_W-1:0] hid_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [DONE_ACK_W-1:0] done_ack_t;
  typedef logic [SLICE_BITS-1:0] slice_t;
  typedef logic [SF_INDEX_W-1:0] sf_index_t;
  typedef logic [SF_TAG_W-1:0] sf_tag_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [WB_W-1:0] wb_t;
  typedef logic [DATA_W-1:0] data_t;

  // Cache line states, as reported by agents and granted by the home
  typedef enum logic [2:0] {
    ST_I = 3'd0,
    ST_S = 3'd1,
    ST_E = 3'd2,
    ST_O = 3'd3,
    ST_M = 3'd4
  } state_e;

  // Request link
  typedef enum logic [2:0] {
    REQ_FETCH_SHARED = 3'd0,
    REQ_FETCH_OWNED  = 3'd1,
    REQ_UPGRADE      = 3'd2,
    REQ_DROP         = 3'd3,
    REQ_ATOMIC       = 3'd4
  } req_op_e;

  typedef enum logic [1:0] {
    ATOMIC_ADD  = 2'd0,
    ATOMIC_SWAP = 2'd1,
    ATOMIC_CAS  = 2'd2
  } atomic_op_e;

  typedef struct packed {
    req_op_e     op;
    agent_t      src;
    txn_t        txn;
    logic        resend;
    line_addr_t  line;
    atomic_op_e  atomic_op;
    logic        atomic_wide;
    logic [3:0]  atomic_word;
    logic [63:0] operand;
    logic [63:0] compare;
  } req_flit_t;

  // Snoop link
  typedef enum logic [2:0] {
    SNP_FWD_SHARED = 3'd0,
    SNP_FWD_OWNED  = 3'd1,
    SNP_KILL       = 3'd2,
    SNP_KILL_ALL   = 3'd3,
    SNP_RECALL     = 3'd4,
    SNP_RECOVER    = 3'd5,
    SNP_COPY       = 3'd6,
    SNP_STASH      = 3'd7
  } snp_op_e;

  // hid names the entry that the target answers. ack_hid is only used by a
  // forward: the owner copies it into its data flit, and the requester's
  // done-ack carries it back.
  typedef struct packed {
    snp_op_e    op;
    agent_t     dst;
    hid_t       hid;
    hid_t       ack_hid;
    line_addr_t line;
    agent_t     requester;
    txn_t       requester_txn;
  } snp_flit_t;

  // Response link, agent to home
  typedef enum logic [1:0] {
    RIN_SNOOP_ACK = 2'd0,
    RIN_FWD_DONE = 2'd1,
    RIN_DONE_ACK = 2'd2,
    RIN_STASH_ACCEPT = 2'd3
  } rin_op_e;

  typedef struct packed {
    rin_op_e op;
    agent_t  src;
    hid_t    hid;
    state_e  state;
  } rsp_in_flit_t;

  // Response link, home to agent
  typedef enum logic [1:0] {
    ROUT_UPGRADED = 2'd0,
    ROUT_DROP_ACK = 2'd1,
    ROUT_RETRY    = 2'd2,
    ROUT_RESEND   = 2'd3
  } rout_op_e;

  typedef struct packed {
    rout_op_e   op;
    agent_t     dst;
    txn_t       txn;
    hid_t       hid;
    line_addr_t line;
  } rsp_out_flit_t;

  // Data link, home to agent; forwarding owners use the same format
  typedef enum logic [1:0] {
    DOUT_FILL       = 2'd0,
    DOUT_ATOMIC_OLD = 2'd1,
    DOUT_FORWARD    = 2'd2
  } dout_op_e;

  typedef struct packed {
    dout_op_e   op;
    agent_t     dst;
    txn_t       txn;
    hid_t       hid;
    state_e     state;
    line_addr_t line;
    logic       beat;
    data_t      data;
  } dat_out_flit_t;

  // Data link, agent to home
  typedef enum logic {
    DIN_FLUSH      = 1'b0,
    DIN_SNOOP_DATA = 1'b1
  } din_op_e;

  typedef struct packed {
    din_op_e    op;
    agent_t     src;
    txn_t       txn;
    hid_t       hid;
    state_e     state;
    line_addr_t line;
    logic       beat;
    data_t      data;
  } dat_in_flit_t;

  // Requests as the trackers see them; I/O accesses come from the bridge
  typedef enum logic [2:0] {
    HOP_FETCH_SHARED = 3'd0,
    HOP_FETCH_OWNED  = 3'd1,
    HOP_UPGRADE      = 3'd2,
    HOP_ATOMIC       = 3'd3,
    HOP_IO_READ      = 3'd4,
    HOP_IO_WRITE     = 3'd5
  } home_op_e;

  // For I/O accesses txn is the bridge's transaction index and agent is
  // unused. io_full marks a write of all 64 bytes, which needs no old data.
  // stash marks an I/O write whose line is then offered to stash_target.
  typedef struct packed {
    home_op_e   op;
    agent_t     agent;
    txn_t       txn;
    line_addr_t line;
    logic       io_full;
    logic       stash;
    agent_t     stash_target;
  } trk_req_t;

  // AXI slave write user field
  typedef struct packed {
    logic                      stash;
    logic [STASH_TARGET_W-1:0] target;
  } io_awuser_t;

  // Atomic arguments, kept per tracker in the operand array
  typedef struct packed {
    atomic_op_e  op;
    logic        wide;
    logic [3:0]  word;
    logic [63:0] operand;
    logic [63:0] compare;
  } atomic_args_t;

  // Parked request. Agents send only the four home ops below HOP_IO_READ, so
  // two op bits are kept, and a large-build entry fits three 64-bit columns.
  localparam int unsigned PARK_OP_W = 2;

  typedef struct packed {
    logic [PARK_OP_W-1:0] op;
    agent_t               agent;
    txn_t                 txn;
    line_addr_t           line;
    atomic_args_t         args;
  } park_req_t;

  // Snoop filter directory field
  typedef enum logic [2:0] {
    DIR_INVALID    = 3'd0,
    DIR_EXACT      = 3'd1,
    DIR_COUNT      = 3'd2,
    DIR_SHARED_ALL = 3'd3,
    DIR_RETIRED    = 3'd4
  } dir_kind_e;

  typedef struct packed {
    dir_kind_e                 kind;
    logic                      owner_valid;
    agent_t                    owner;
    logic [SHARER_FIELD_W-1:0] sharers;
  } sf_dir_t;

  localparam int unsigned SF_DIR_W = $bits(sf_dir_t);

  typedef struct packed {
    sf_tag_t tag;
    sf_dir_t dir;
  } sf_entry_t;

  // Directory state as a tracker keeps it while the line is busy
  typedef struct packed {
    dir_kind_e  kind;
    logic       owner_valid;
    agent_t     owner;
    agent_vec_t sharers;
    agent_cnt_t count;
  } dir_live_t;

  // Snoop filter lookup, issued by the request lane, a parked tracker or a back-invalidation slot
  // A stash lookup reserves the hit way, or on a miss an invalid way that is
  // not busy, and never parks or asks for a victim
  typedef struct packed {
    hid_t       hid;
    line_addr_t line;
    logic       alloc;
    logic       stash;
  } sf_lookup_t;

  typedef struct packed {
    hid_t      hid;
    sf_index_t set;
    logic      hit;
    way_t      way;
    sf_dir_t   dir;
    logic      need_victim;
    sf_entry_t victim;
    logic      park;
    logic      wake_seen;
    logic      recover;
    logic      stash_way;
  } sf_lookup_rsp_t;

  // Eviction read-modify-write for an idle line
  typedef struct packed {
    line_addr_t line;
    agent_t     agent;
    logic       flush;
  } sf_rmw_t;

  // Completion write of a tracker or slot; write low only gives the way back.
  // With handoff set the busy record is not cleared but passes to next_hid
  // (a done-ack entry), which later gives it back with write low.
  typedef struct packed {
    hid_t       hid;
    logic       write;
    logic       handoff;
    hid_t       next_hid;
    line_addr_t line;
    way_t       way;
    sf_dir_t    dir;
  } sf_write_t;

  // Victim read of a back-invalidation slot: the way's entry is read behind
  // every earlier operation on its set and then written invalid
  typedef struct packed {
    hid_t       hid;
    line_addr_t line;
    way_t       way;
  } sf_victim_t;

  typedef struct packed {
    hid_t    hid;
    logic    valid;
    sf_dir_t dir;
  } sf_victim_rsp_t;

  // Eviction handed to the line's active tracker or slot
  typedef struct packed {
    hid_t   hid;
    agent_t agent;
    logic   flush;
    state_e state;
    wb_t    wb_entry;
  } absorb_t;

  // Snoop data header, raised once both beats are in the home id's slot
  typedef struct packed {
    hid_t   hid;
    agent_t agent;
    state_e state;
  } snoop_data_t;

  // Snoop job: one flit per target bit, lowest agent first
  typedef struct packed {
    hid_t       hid;
    hid_t       ack_hid;
    snp_op_e    op;
    agent_vec_t targets;
    line_addr_t line;
    agent_t     requester;
    txn_t       requester_txn;
  } snp_job_t;

  // Completion to the requester
  // An I/O read's line goes to the I/O bridge instead of the data link
  typedef enum logic [1:0] {
    COMP_UPGRADED   = 2'd0,
    COMP_FILL       = 2'd1,
    COMP_ATOMIC_OLD = 2'd2,
    COMP_IO_READ    = 2'd3
  } comp_kind_e;

  // ack_hid goes out in the completion and names the done-ack entry (or the
  // tracker itself) that the requester's done-ack must reach. A stash fill
  // reads its line from write-back entry wb_entry instead of the data slot.
  typedef struct packed {
    tracker_t   tracker;
    hid_t       ack_hid;
    comp_kind_e kind;
    agent_t     dst;
    txn_t       txn;
    state_e     state;
    line_addr_t line;
    logic       from_wb;
    wb_t        wb_entry;
  } comp_req_t;

  // Memory reads and tracker-sourced memory writes
  typedef struct packed {
    tracker_t   tracker;
    line_addr_t line;
  } mem_rd_t;

  // How the line is changed on its way from the data slot to the write-back
  // buffer: the atomic ALU result at the operand's offset, or the I/O
  // bridge's written bytes of transaction txn. For an I/O merge the bytes
  // written to memory are strobe or the bridge's own strobe.
  // A stashed write's entry stays allocated after its write response until
  // the stash has ended, because the stash fill reads the line from it.
  typedef enum logic [1:0] {
    MODIFY_NONE   = 2'd0,
    MODIFY_ATOMIC = 2'd1,
    MODIFY_IO     = 2'd2
  } line_modify_e;

  typedef struct packed {
    tracker_t                             tracker;
    line_addr_t                           line;
    logic [AXI_STRB_W*BEATS_PER_LINE-1:0] strobe;
    line_modify_e                         modify;
    txn_t                                 txn;
    logic                                 stash;
  } mem_wr_t;

  // Written bytes of one I/O write, read by the data path during the merge
  typedef struct packed {
    logic [AXI_STRB_W*BEATS_PER_LINE-1:0]  strobe;
    logic [BEATS_PER_LINE-1:0][DATA_W-1:0] data;
  } io_line_t;

  // Error events, collected by the register block
  typedef enum logic [3:0] {
    ERR_SF_SINGLE      = 4'd0,
    ERR_SF_DIR_DOUBLE  = 4'd1,
    ERR_SF_TAG_DOUBLE  = 4'd2,
    ERR_PROTOCOL       = 4'd3,
    ERR_AXI_READ       = 4'd4,
    ERR_AXI_WRITE      = 4'd5,
    ERR_IO_UNSUPPORTED = 4'd6
  } err_class_e;

  typedef struct packed {
    err_class_e class_;
    sf_index_t  set;
    way_t       way;
    line_addr_t line;
    agent_t     agent;
  } err_event_t;

  // Error log sources. Units whose causes can meet in one cycle offer one
  // record per cause, so no cause waits behind another.
  localparam int unsigned ENGINE_ERR_SOURCES = 5;
  localparam int unsigned BI_ERR_SOURCES = 2;

  // Unused speculative reads can end on a release and a hand-off in one cycle
  localparam int SPEC_DROP_COUNT_W = 2;

  // Event counter increments of one cycle
  typedef struct packed {
    logic request;
    logic retry;
    logic snoop;
    logic mem_read;
    logic [SPEC_DROP_COUNT_W-1:0] spec_dropped;
    logic mem_write;
    logic eviction;
    logic back_inval;
    logic stash_accepted;
    logic stash_declined;
    logic stash_dropped;
  } perf_event_t;

  // Home id kinds
  function automatic logic hid_is_tracker(hid_t hid);
    return int'(hid) < SLOT_HID_BASE;
  endfunction

  function automatic logic hid_is_slot(hid_t hid);
    return int'(hid) >= SLOT_HID_BASE && int'(hid) < DONE_ACK_HID_BASE;
  endfunction

  function automatic logic hid_is_done_ack(hid_t hid);
    return int'(hid) >= DONE_ACK_HID_BASE && int'(hid) < NUM_HOME_IDS;
  endfunction

  // Line address fields
  function automatic sf_index_t line_index(line_addr_t line);
    return line[SLICE_BITS+:SF_INDEX_W];
  endfunction

  function automatic sf_tag_t line_tag(line_addr_t line);
    return line[LINE_ADDR_W-1-:SF_TAG_W];
  endfunction

  function automatic bank_t line_bank(line_addr_t line);
    return line[SLICE_BITS+:BANK_W];
  endfunction

  function automatic logic [BANK_SET_W-1:0] line_bank_set(line_addr_t line);
    return line[SLICE_BITS+BANK_W+:BANK_SET_W];
  endfunction

  function automatic agent_cnt_t popcount_agents(agent_vec_t vec);
    agent_cnt_t count;
    count = '0;
    for (int i = 0; i < NUM_AGENTS; i++) begin
      count = count + agent_cnt_t'(vec[i]);
    end
    return count;
  endfunction

  // Stored field to live state. Count mode keeps only the count, so the
  // sharer vector is zero there.
  function automatic dir_live_t dir_decode(sf_dir_t dir);
    dir_live_t live;
    logic [PTR_NUM_W-1:0] num;
    live = '0;
    live.kind = dir.kind;
    live.owner_valid = dir.owner_valid;
    live.owner = dir.owner;
    if (dir.kind == DIR_EXACT) begin
      if (SF_POINTER_MODE) begin
        num = dir.sharers[MAX_POINTERS*AGENT_W+:PTR_NUM_W];
        for (int p = 0; p < MAX_POINTERS; p++) begin
          if (PTR_NUM_W'(p) < num) begin
            live.sharers[dir.sharers[p*AGENT_W+:AGENT_W]] = 1'b1;
          end
        end
      end else begin
        live.sharers = agent_vec_t'(dir.sharers);
      end
    end else if (dir.kind == DIR_COUNT) begin
      live.count = dir.sharers[AGENT_CNT_W-1:0];
    end
    if (dir.kind != DIR_EXACT && dir.kind != DIR_COUNT) begin
      live.owner_valid = 1'b0;
    end
    return live;
  endfunction

  // Live state to stored field. An exact list past the pointer limit enters
  // count mode, and a count that reaches zero leaves it. Pointer slot p takes
  // the sharer with exactly p sharers below it. Those ranks come from
  // saturating prefix counts, so no pointer is carried from agent to agent.
  function automatic sf_dir_t dir_encode(dir_live_t live);
    localparam logic [PTR_NUM_W-1:0] RANK_MAX = '1;
    logic [PTR_NUM_W-1:0] up_to[NUM_AGENTS];
    logic [PTR_NUM_W-1:0] below;
    logic [PTR_NUM_W:0] sum;
    agent_cnt_t partial[NUM_AGENTS];
    agent_cnt_t count;
    agent_t pointer;
    sf_dir_t dir;

    // Sharers at or below each agent, saturating
    for (int a = 0; a < NUM_AGENTS; a++) begin
      up_to[a] = PTR_NUM_W'(live.sharers[a]);
    end
    for (int distance = 1; distance < NUM_AGENTS; distance = distance * 2) begin
      for (int a = NUM_AGENTS - 1; a >= distance; a--) begin
        sum = {1'b0, up_to[a]} + {1'b0, up_to[a-distance]};
        up_to[a] = sum[PTR_NUM_W] ? RANK_MAX : sum[PTR_NUM_W-1:0];
      end
    end

    // Sharer count as an adder tree
    for (int a = 0; a < NUM_AGENTS; a++) begin
      partial[a] = agent_cnt_t'(live.sharers[a]);
    end
    for (int width = 1; width < NUM_AGENTS; width = width * 2) begin
      for (int a = 0; a + width < NUM_AGENTS; a = a + 2 * width) begin
        partial[a] = partial[a] + partial[a+width];
      end
    end
    count = partial[0];

    dir = '0;
    dir.kind = live.kind;
    dir.owner_valid = live.owner_valid;
    dir.owner = live.owner_valid ? live.owner : '0;
    unique case (live.kind)
      DIR_EXACT: begin
        if (!live.owner_valid && count == '0) begin
          dir = '0;
        end else if (SF_POINTER_MODE && count > agent_cnt_t'(MAX_POINTERS)) begin
          dir.kind = DIR_COUNT;
          dir.sharers[AGENT_CNT_W-1:0] = count;
        end else if (SF_POINTER_MODE) begin
          for (int p = 0; p < MAX_POINTERS; p++) begin
            pointer = '0;
            for (int a = 0; a < NUM_AGENTS; a++) begin
              below = up_to[a] - PTR_NUM_W'(live.sharers[a]);
              if (live.sharers[a] && below == PTR_NUM_W'(p)) begin
                pointer = pointer | agent_t'(a);
              end
            end
            dir.sharers[p*AGENT_W+:AGENT_W] = pointer;
          end
          dir.sharers[MAX_POINTERS*AGENT_W+:PTR_NUM_W] = PTR_NUM_W'(count);
        end else begin
          dir.sharers = SHARER_FIELD_W'(live.sharers);
        end
      end
      DIR_COUNT: begin
        if (live.count == '0 && !live.owner_valid) begin
          dir = '0;
        end else if (live.count == '0) begin
          dir.kind = DIR_EXACT;
        end else begin
          dir.sharers[AGENT_CNT_W-1:0] = live.count;
        end
      end
      DIR_SHARED_ALL, DIR_RETIRED: begin
        dir.owner_valid = 1'b0;
        dir.owner = '0;
      end
      default: dir = '0;
    endcase
    return dir;
  endfunction

  // A copy dropped by an agent. In count mode the agent is assumed counted.
  function automatic dir_live_t dir_remove(dir_live_t live, agent_t agent);
    dir_live_t result;
    result = live;
    if (live.owner_valid && live.owner == agent) begin
      result.owner_valid = 1'b0;
    end else if (live.kind == DIR_EXACT) begin
      result.sharers[agent] = 1'b0;
    end else if (live.kind == DIR_COUNT && live.count != '0) begin
      result.count = live.count - 1'b1;
    end
    return result;
  endfunction

endpackage
