// Evictions absorbed by a tracker. Before the plan they are collected for the
// decision, which takes them out of the entry it reads. After the plan an
// eviction from an agent that still owes an answer waits for that answer, and
// any other is taken out of the live entry at once.
module sph_tracker_absorb
  import sph_cfg_pkg::*;
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic   clear_i,
    input logic   valid_i,
    input agent_t agent_i,
    input logic   waiting_i,
    input logic   owes_i,

    // Go of a held miss, and whether its loaded job owes every answer
    input logic go_i,
    input logic go_owes_i,

    // Live entry before this cycle's changes
    input dir_live_t live_i,

    output agent_vec_t absorbed_o,
    output agent_cnt_t absorbed_count_o,
    output agent_vec_t evicted_owed_o,
    output logic       live_o,
    output logic       listed_o,
    output logic       edit_o
);

  `include "sph_assert.svh"

  // Before the plan
  agent_vec_t absorbed_q, absorbed_d;
  agent_cnt_t absorbed_count_q, absorbed_count_d;

  // From agents that owe an answer
  agent_vec_t evicted_owed_q, evicted_owed_d;
  logic listed;
  logic before_plan;

  // A held miss is before its plan until its go. The go comes late, so the
  // eviction's fate in that cycle is worked out apart and picked last.
  assign before_plan = waiting_i && !go_i;
  assign live_o = valid_i && (go_i ? !go_owes_i : (!waiting_i && !owes_i));
  assign listed = (live_i.owner_valid && live_i.owner == agent_i) ||
      (live_i.kind == DIR_EXACT && live_i.sharers[agent_i]) ||
      (live_i.kind == DIR_COUNT && live_i.count != '0);
  assign edit_o = live_o && listed;
  assign listed_o = listed;

  always_comb begin
    absorbed_d = absorbed_q;
    absorbed_count_d = absorbed_count_q;
    evicted_owed_d = evicted_owed_q;
    if (valid_i) begin
      if (before_plan) begin
        absorbed_d[agent_i] = 1'b1;
        absorbed_count_d = absorbed_count_q + 1'b1;
      end else if (owes_i) begin
        // Its own answer decides the data source later
        evicted_owed_d[agent_i] = 1'b1;
      end
    end
    if (clear_i) begin
      absorbed_d = '0;
      absorbed_count_d = '0;
      evicted_owed_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      absorbed_q <= '0;
      absorbed_count_q <= '0;
      evicted_owed_q <= '0;
    end else begin
      absorbed_q <= absorbed_d;
      absorbed_count_q <= absorbed_count_d;
      evicted_owed_q <= evicted_owed_d;
    end
  end

  assign absorbed_o = absorbed_q;
  assign absorbed_count_o = absorbed_count_q;
  assign evicted_owed_o = evicted_owed_q;

  `SPH_ASSERT(absorbed_counted_a, absorbed_count_q >= agent_cnt_t'($countones(absorbed_q)), clk_i,
              rst_ni)

endmodule
