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

  // What a tracker tells the shared decision logic
  typedef struct packed {
    home_op_e   op;
    agent_t     agent;
    agent_vec_t absorbed;
    agent_cnt_t absorbed_count;
  } decide_in_t;

  // Plan for one transaction, loaded into its tracker at the end of cycle 4
  typedef struct packed {
    logic       park;
    logic       give_back;
    logic       wake_seen;
    way_t       way;
    dir_live_t  live;
    logic       job_a_valid;
    snp_op_e    job_a_op;
    agent_vec_t job_a_targets;
    logic       job_b_valid;
    snp_op_e    job_b_op;
    agent_vec_t job_b_targets;
    agent_vec_t owed;
    agent_vec_t must;
    agent_vec_t counted;
    agent_cnt_t holders_needed;
    logic       comp_needed;
    comp_kind_e comp_kind;
    state_e     grant;
    data_src_e  data_src;
    logic       owner_snooped;
    agent_t     snooped_owner;
    logic       forward_shared;
    logic       error;
  } decision_t;

  function automatic agent_cnt_t count_ones(agent_vec_t vec);
    agent_cnt_t partial[NUM_AGENTS];
    for (int a = 0; a < NUM_AGENTS; a++) begin
      partial[a] = agent_cnt_t'(vec[a]);
    end
    for (int width = 1; width < NUM_AGENTS; width = width * 2) begin
      for (int a = 0; a + width < NUM_AGENTS; a = a + 2 * width) begin
        partial[a] = partial[a] + partial[a+width];
      end
    end
    return partial[0];
  endfunction

  // Same result as dir_encode. The pointer slots come from prefix counts of
  // the sharer vector, so no carry chain runs through all agents.
  function automatic sf_dir_t dir_pack(dir_live_t live);
    localparam int unsigned RANK_W = PTR_NUM_W;
    localparam logic [RANK_W-1:0] RANK_MAX = '1;
    logic [RANK_W-1:0] prefix[NUM_AGENTS];
    logic [RANK_W:0] sum;
    logic [RANK_W-1:0] rank;
    agent_cnt_t count;
    agent_t pointer;
    sf_dir_t dir;

    for (int a = 0; a < NUM_AGENTS; a++) begin
      prefix[a] = RANK_W'(live.sharers[a]);
    end
    for (int distance = 1; distance < NUM_AGENTS; distance = distance * 2) begin
      for (int a = NUM_AGENTS - 1; a >= distance; a--) begin
        sum = {1'b0, prefix[a]} + {1'b0, prefix[a-distance]};
        prefix[a] = sum[RANK_W] ? RANK_MAX : sum[RANK_W-1:0];
      end
    end

    count = count_ones(live.sharers);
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
              rank = prefix[a] - RANK_W'(live.sharers[a]);
              if (live.sharers[a] && rank == RANK_W'(p)) begin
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

endpackage
