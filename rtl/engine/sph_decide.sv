// Directory decision of cycle 4, which all trackers share.
// The lookup result is decoded, the evictions that the tracker absorbed before
// its lookup are taken out, and the request type picks the snoops, the data
// source, the granted state and the live directory state the line will end in.
// Answers that arrive later only edit the forwarding owner's entry.
module sph_decide
  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_engine_pkg::*;
(
    // The home id and victim entry are consumed elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input  sf_lookup_rsp_t lk_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  decide_in_t     tracker_i,
    output decision_t      decision_o
);

  dir_live_t  stored;
  dir_live_t  live;
  agent_vec_t requester_bit;
  agent_vec_t owner_bit;
  agent_vec_t other_owner_bit;
  agent_vec_t all_agents;
  agent_vec_t others;
  logic       count_mode;
  logic       owner_gone;
  logic       owner_is_requester;
  logic       other_owner;
  logic       recover;
  logic       upgrade_in_place;
  logic       alone;

  assign all_agents = '1;

  // Stored state with absorbed evictions taken out
  always_comb begin
    stored = lk_rsp_i.hit ? dir_decode(lk_rsp_i.dir) : '0;
    live = stored;
    owner_gone = stored.owner_valid && tracker_i.absorbed[stored.owner];
    if (owner_gone) begin
      live.owner_valid = 1'b0;
    end
    live.sharers = stored.sharers & ~tracker_i.absorbed;
    if (stored.kind == DIR_COUNT) begin
      live.count = stored.count - tracker_i.absorbed_count + agent_cnt_t'(owner_gone);
    end
  end

  assign recover = lk_rsp_i.recover || (lk_rsp_i.hit &&
      (lk_rsp_i.dir.kind == DIR_SHARED_ALL || lk_rsp_i.dir.kind == DIR_RETIRED));
  assign count_mode = (live.kind == DIR_COUNT);
  assign requester_bit = agent_vec_t'(1) << tracker_i.agent;
  assign owner_bit = live.owner_valid ? (agent_vec_t'(1) << live.owner) : '0;
  assign owner_is_requester = live.owner_valid && (live.owner == tracker_i.agent);
  assign other_owner = live.owner_valid && !owner_is_requester;
  assign other_owner_bit = other_owner ? owner_bit : '0;
  assign others = live.sharers & ~requester_bit & ~owner_bit;
  assign alone = count_mode ? (live.count == '0) : (others == '0);
  assign upgrade_in_place = (tracker_i.op == HOP_UPGRADE) &&
      (owner_is_requester || (!count_mode && live.sharers[tracker_i.agent]));

  always_comb begin
    decision_o = '0;
    decision_o.way = lk_rsp_i.way;
    decision_o.wake_seen = lk_rsp_i.wake_seen;
    decision_o.comp_kind = COMP_FILL;
    decision_o.grant = ST_M;
    decision_o.snooped_owner = live.owner;

    // Requester as sole owner, the end state of every request for M
    decision_o.live = '0;
    decision_o.live.kind = DIR_EXACT;
    decision_o.live.owner_valid = 1'b1;
    decision_o.live.owner = tracker_i.agent;

    if (lk_rsp_i.park || lk_rsp_i.need_victim) begin
      decision_o.park = 1'b1;
      decision_o.give_back = lk_rsp_i.need_victim;
      decision_o.live = '0;

    end else if (recover) begin
      // Every agent answers and gives up its copy, an owner with its data
      decision_o.job_a_valid = 1'b1;
      decision_o.job_a_op = SNP_RECOVER;
      decision_o.job_a_targets = all_agents;
      decision_o.owed = all_agents;
      decision_o.must = all_agents;
      decision_o.comp_needed = 1'b1;
      decision_o.data_src = SRC_RECALL;
      decision_o.grant = (tracker_i.op == HOP_FETCH_SHARED) ? ST_E : ST_M;
      decision_o.error = !(tracker_i.op inside {HOP_FETCH_SHARED, HOP_FETCH_OWNED, HOP_UPGRADE});

    end else begin
      unique case (tracker_i.op)
        HOP_FETCH_SHARED: begin
          decision_o.comp_needed = 1'b1;
          decision_o.data_src = SRC_MEMORY;
          if (other_owner) begin
            decision_o.job_a_valid = 1'b1;
            decision_o.job_a_op = SNP_FWD_SHARED;
            decision_o.job_a_targets = owner_bit;
            decision_o.owed = owner_bit;
            decision_o.must = owner_bit;
            decision_o.comp_needed = 1'b0;
            decision_o.data_src = SRC_FORWARD;
            decision_o.owner_snooped = 1'b1;
            decision_o.forward_shared = 1'b1;
          end
          decision_o.error = owner_is_requester;
          if (!live.owner_valid && alone) begin
            decision_o.grant = ST_E;
          end else begin
            decision_o.grant = ST_S;
            decision_o.live = live;
            decision_o.live.kind = count_mode ? DIR_COUNT : DIR_EXACT;
            if (count_mode) begin
              decision_o.live.count = live.count + 1'b1;
            end else begin
              decision_o.live.sharers = live.sharers | requester_bit;
            end
          end
        end

        HOP_FETCH_OWNED, HOP_UPGRADE: begin
          decision_o.comp_needed = 1'b1;
          decision_o.data_src = SRC_MEMORY;
          decision_o.error = (tracker_i.op == HOP_FETCH_OWNED) && owner_is_requester;

          if (upgrade_in_place) begin
            // Requester keeps its data, every other copy is killed
            decision_o.comp_kind = COMP_UPGRADED;
            decision_o.data_src  = SRC_NONE;
            if (count_mode && !alone) begin
              decision_o.job_a_valid = 1'b1;
              decision_o.job_a_op = SNP_KILL_ALL;
              decision_o.job_a_targets = ~requester_bit;
              decision_o.owed = ~requester_bit;
              decision_o.counted = ~requester_bit;
              decision_o.holders_needed = live.count;
            end else if (!count_mode && (others | other_owner_bit) != '0) begin
              decision_o.job_a_valid = 1'b1;
              decision_o.job_a_op = SNP_KILL;
              decision_o.job_a_targets = others | other_owner_bit;
              decision_o.owed = others | other_owner_bit;
              decision_o.must = others | other_owner_bit;
            end

          end else if (other_owner && alone) begin
            decision_o.job_a_valid = 1'b1;
            decision_o.job_a_op = SNP_FWD_OWNED;
            decision_o.job_a_targets = owner_bit;
            decision_o.owed = owner_bit;
            decision_o.must = owner_bit;
            decision_o.comp_needed = 1'b0;
            decision_o.data_src = SRC_FORWARD;
            decision_o.owner_snooped = 1'b1;

          end else begin
            // Kill the sharers, and take the data from the owner or memory
            if (count_mode && !alone) begin
              decision_o.job_a_valid = 1'b1;
              decision_o.job_a_op = SNP_KILL_ALL;
              if (tracker_i.op == HOP_UPGRADE) begin
                decision_o.job_a_targets = ~owner_bit;
                decision_o.must = requester_bit;
              end else begin
                decision_o.job_a_targets = ~owner_bit & ~requester_bit;
              end
              decision_o.owed = decision_o.job_a_targets;
              decision_o.counted = decision_o.job_a_targets;
              decision_o.holders_needed = live.count;
            end else if (!count_mode && others != '0) begin
              decision_o.job_a_valid = 1'b1;
              decision_o.job_a_op = SNP_KILL;
              decision_o.job_a_targets = others;
              decision_o.owed = others;
              decision_o.must = others;
            end
            if (other_owner) begin
              decision_o.job_b_valid = 1'b1;
              decision_o.job_b_op = SNP_RECALL;
              decision_o.job_b_targets = owner_bit;
              decision_o.owed = decision_o.owed | owner_bit;
              decision_o.must = decision_o.must | owner_bit;
              decision_o.data_src = SRC_RECALL;
              decision_o.owner_snooped = 1'b1;
            end
          end
        end

        default: begin
          // Atomics and I/O are not served yet, so the entry is left as found
          decision_o.error = 1'b1;
          decision_o.live  = live;
        end
      endcase
    end
  end

endmodule
