// Types shared by the protocol engine modules
package sph_engine_pkg;

  import sph_cfg_pkg::*;
  import sph_pkg::*;

  // Where the requester's data comes from
  typedef enum logic [1:0] {
    SRC_NONE    = 2'd0,
    SRC_MEMORY  = 2'd1,
    SRC_FORWARD = 2'd2,
    SRC_RECALL  = 2'd3
  } data_src_e;

  // What a tracker tells the shared decision logic. read_needed is set while
  // the tracker would still issue a memory read for a memory-sourced fill (no
  // read outstanding or returned, no flush or snoop data in its slot).
  typedef struct packed {
    home_op_e   op;
    agent_t     agent;
    txn_t       txn;
    line_addr_t line;
    agent_vec_t absorbed;
    agent_cnt_t absorbed_count;
    logic       read_needed;
    logic       io_full;
    logic       stash;
    agent_t     stash_target;
  } decide_in_t;

  // Plan for one transaction, loaded into its tracker at the end of cycle 5.
  // way_valid is low for a miss that reserved no way (atomics and I/O do not
  // allocate), and such a tracker skips its snoop filter write. write_entry
  // low gives the way back unchanged.
  // stash_go adds the stash phase to an I/O write, and stash_whole makes a
  // partial one take the whole line. stash_with_first is set when the target
  // owes no first-phase answer, so its stash snoop goes with the first jobs.
  // stash_dropped marks a stash that found no way.
  typedef struct packed {
    logic         park;
    logic         give_back;
    logic         wake_seen;
    way_t         way;
    logic         way_valid;
    logic         write_entry;
    dir_live_t    live;
    logic         job_a_valid;
    snp_op_e      job_a_op;
    agent_vec_t   job_a_targets;
    logic         job_b_valid;
    snp_op_e      job_b_op;
    agent_vec_t   job_b_targets;
    agent_vec_t   owed;
    agent_vec_t   must;
    agent_vec_t   counted;
    agent_cnt_t   holders_needed;
    logic         comp_needed;
    comp_kind_e   comp_kind;
    state_e       grant;
    data_src_e    data_src;
    logic         owner_snooped;
    agent_t       snooped_owner;
    logic         forward_shared;
    logic         owner_keeps;
    logic         mem_write;
    line_modify_e modify;
    logic         error;
    logic         stash_go;
    logic         stash_whole;
    logic         stash_with_first;
    logic         stash_dropped;
    agent_t       stash_target;
  } decision_t;

  // Error log sources of the engine, in the log's order
  localparam int unsigned ERR_SOURCE_TABLE = 0;
  localparam int unsigned ERR_SOURCE_ANSWER = 1;
  localparam int unsigned ERR_SOURCE_SNOOP_DATA = 2;
  localparam int unsigned ERR_SOURCE_ABSORB = 3;
  localparam int unsigned ERR_SOURCE_DECISION = 4;

  // A tracker's protocol error causes of one cycle, registered. held is set
  // when the tracker held a line in the cycle of the causes.
  typedef struct packed {
    logic answer;
    logic snoop_data;
    logic absorb;
    logic decision;
    logic held;
  } trk_err_t;

`ifndef SYNTHESIS
  // The directory encoder as first written, with a pointer carried from agent
  // to agent. Kept for the assertion that dir_encode still matches it.
  function automatic sf_dir_t dir_encode_serial(dir_live_t live);
    sf_dir_t dir;
    agent_cnt_t count;
    logic [PTR_NUM_W-1:0] num;
    dir = '0;
    dir.kind = live.kind;
    dir.owner_valid = live.owner_valid;
    dir.owner = live.owner_valid ? live.owner : '0;
    count = '0;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      count = count + agent_cnt_t'(live.sharers[a]);
    end
    unique case (live.kind)
      DIR_EXACT: begin
        if (!live.owner_valid && count == '0) begin
          dir = '0;
        end else if (SF_POINTER_MODE && count > agent_cnt_t'(MAX_POINTERS)) begin
          dir.kind = DIR_COUNT;
          dir.sharers[AGENT_CNT_W-1:0] = count;
        end else if (SF_POINTER_MODE) begin
          num = '0;
          for (int a = 0; a < NUM_AGENTS; a++) begin
            if (live.sharers[a] && num < PTR_NUM_W'(MAX_POINTERS)) begin
              dir.sharers[num*AGENT_W+:AGENT_W] = agent_t'(a);
              num = num + 1'b1;
            end
          end
          dir.sharers[MAX_POINTERS*AGENT_W+:PTR_NUM_W] = num;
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
`endif

endpackage
