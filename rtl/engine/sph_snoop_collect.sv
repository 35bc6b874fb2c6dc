// Snoop answers owed to one home id, and holder answers for count mode. A load
// takes the decision's plan, and a go loads all agents or none as owed with
// nothing counted. The go comes late, so its terms are formed apart and it
// selects them just before the registers.
module sph_snoop_collect
  import sph_cfg_pkg::*;
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       load_i,
    input logic       go_i,
    input logic       go_owed_i,
    input agent_vec_t owed_i,
    input agent_vec_t must_i,
    input agent_vec_t counted_i,
    input agent_cnt_t holders_needed_i,

    // Response link and data link answers
    input  logic   rsp_valid_i,
    input  agent_t rsp_agent_i,
    input  logic   rsp_holder_i,
    output logic   rsp_expected_o,
    input  logic   data_valid_i,
    input  agent_t data_agent_i,
    output logic   data_expected_o,
    // The same when no plan loads, which is all that the live entry needs
    output logic   data_expected_held_o,

    input  logic   evict_valid_i,
    input  agent_t evict_agent_i,
    output logic   evict_owes_o,

    output agent_vec_t owed_o,
    output logic       needed_in_o,
    output logic       all_in_o
);

  `include "sph_assert.svh"

  logic holder_rsp;
  logic holder_evict;
  logic holder_rsp_held;
  logic holder_evict_held;
  logic both_same_agent;
  agent_vec_t owed_q, owed_d, owed_base;
  agent_vec_t must_q, must_d;
  agent_vec_t counted_q, counted_d, counted_base;
  agent_cnt_t needed_q, needed_d;
  agent_cnt_t holders_q, holders_d;
  agent_vec_t owed_go;
  logic       rsp_expected_kept;
  logic       data_expected_kept;
  logic       evict_owes_kept;

  // A load and an eviction can meet in the decision cycle
  assign owed_base = load_i ? owed_i : owed_q;
  assign counted_base = load_i ? counted_i : counted_q;

  // Each bit is picked before the load select, which comes late
  assign rsp_expected_kept = load_i ? owed_i[rsp_agent_i] : owed_q[rsp_agent_i];
  assign data_expected_kept = (load_i ? owed_i[data_agent_i] : owed_q[data_agent_i]) &&
      !(both_same_agent && rsp_expected_kept);
  assign evict_owes_kept = load_i ? owed_i[evict_agent_i] : owed_q[evict_agent_i];
  assign both_same_agent = rsp_valid_i && data_valid_i && (rsp_agent_i == data_agent_i);

  assign rsp_expected_o = go_i ? go_owed_i : rsp_expected_kept;
  assign data_expected_o = go_i ? (go_owed_i && !both_same_agent) : data_expected_kept;
  assign data_expected_held_o = go_i ? (go_owed_i && !both_same_agent) :
      (owed_q[data_agent_i] && !(both_same_agent && owed_q[rsp_agent_i]));
  assign evict_owes_o = go_i ? go_owed_i : evict_owes_kept;

  // An eviction from an owing counted sharer stands for its holder answer
  assign holder_rsp = rsp_valid_i && rsp_expected_kept && rsp_holder_i && counted_base[rsp_agent_i];
  assign holder_evict = evict_valid_i && evict_owes_kept && counted_base[evict_agent_i];
  assign holder_rsp_held = rsp_valid_i && owed_q[rsp_agent_i] && rsp_holder_i &&
      counted_q[rsp_agent_i];
  assign holder_evict_held = evict_valid_i && owed_q[evict_agent_i] && counted_q[evict_agent_i];

  always_comb begin
    owed_d = owed_base;
    counted_d = counted_base;
    must_d = load_i ? must_i : must_q;
    needed_d = load_i ? holders_needed_i : needed_q;

    if (rsp_valid_i && rsp_expected_kept) begin
      owed_d[rsp_agent_i] = 1'b0;
    end
    if (data_valid_i && data_expected_kept) begin
      owed_d[data_agent_i] = 1'b0;
    end
    if (holder_evict) begin
      counted_d[evict_agent_i] = 1'b0;
    end
    // A load starts the count from zero. The decision's vectors come late, so
    // the held count's sum is formed apart from them and the load picks last.
    holders_d = load_i ? (agent_cnt_t'(holder_rsp) + agent_cnt_t'(holder_evict)) :
        (holders_q + agent_cnt_t'(holder_rsp_held) + agent_cnt_t'(holder_evict_held));

    // Plan of a go
    owed_go = go_owed_i ? '1 : '0;
    if (rsp_valid_i && go_owed_i) begin
      owed_go[rsp_agent_i] = 1'b0;
    end
    if (data_valid_i && go_owed_i && !both_same_agent) begin
      owed_go[data_agent_i] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      must_q <= '0;
      counted_q <= '0;
      needed_q <= '0;
      holders_q <= '0;
    end else begin
      owed_q <= go_i ? owed_go : owed_d;
      must_q <= go_i ? (go_owed_i ? '1 : '0) : must_d;
      counted_q <= go_i ? '0 : counted_d;
      needed_q <= go_i ? '0 : needed_d;
      holders_q <= go_i ? '0 : holders_d;
    end
  end

  assign owed_o = owed_q;
  assign all_in_o = (owed_q == '0);
  assign needed_in_o = ((owed_q & must_q) == '0) && (holders_q >= needed_q || all_in_o);

  `SPH_ASSERT(load_quiet_a, (load_i || go_i) |-> owed_q == '0, clk_i, rst_ni)
  `SPH_ASSERT(held_expected_a, !load_i |-> data_expected_held_o == data_expected_o, clk_i, rst_ni)
  `SPH_ASSERT(load_not_at_go_a, !(load_i && go_i), clk_i, rst_ni)
  `SPH_ASSERT(owed_only_falls_a, load_i || go_i || ((owed_d & ~owed_q) == '0), clk_i, rst_ni)
  `SPH_ASSERT(holders_bounded_a, holders_q <= agent_cnt_t'(NUM_AGENTS), clk_i, rst_ni)

endmodule
