// Decision stage of the engine. Lookup results for trackers go through the
// shared decision. A miss that needs a victim while a slot is free is decided
// as a plain miss, and the tracker holds it until the slot has claimed the
// victim's line.
module sph_engine_decide
  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_engine_pkg::*;
#(
    localparam int unsigned N = NUM_TRACKERS
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                          lk_rsp_valid_i,
    input sf_lookup_rsp_t                lk_rsp_i,
    input logic           [       N-1:0] lk_rsp_trackers_i,
    input logic                          bi_slot_free_i,
    input decide_in_t                    trackers_i       [N],
    input logic                          absorb_valid_i,
    input logic           [       N-1:0] absorb_trackers_i,
    input agent_t                        absorb_agent_i,
    input logic                          absorb_flush_i,
    input logic           [SF_BANKS-1:0] wake_i,

    output logic      [N-1:0] decision_hit_o,
    output tracker_t          decision_tracker_o,
    output logic              decision_victim_o,
    output decision_t         decision_o,
    output logic              direct_job_valid_o,
    output snp_job_t          direct_job_o,
    output logic              direct_read_valid_o,
    output mem_rd_t           direct_read_o
);

  `include "sph_assert.svh"

  logic           lookup_ours;
  logic           lookup_victim;
  sf_lookup_rsp_t decide_rsp;

  assign lookup_ours   = lk_rsp_valid_i && (lk_rsp_i.hid < hid_t'(N));
  assign lookup_victim = lk_rsp_i.need_victim && bi_slot_free_i;

  always_comb begin
    decide_rsp = lk_rsp_i;
    decide_rsp.need_victim = lk_rsp_i.need_victim && !bi_slot_free_i;
  end

  sph_decide u_decide (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .lk_valid_i         (lookup_ours),
      .lk_rsp_i           (decide_rsp),
      .lk_trackers_i      (lk_rsp_trackers_i),
      .lk_victim_i        (lookup_victim),
      .trackers_i         (trackers_i),
      .absorb_valid_i     (absorb_valid_i),
      .absorb_trackers_i  (absorb_trackers_i),
      .absorb_agent_i     (absorb_agent_i),
      .absorb_flush_i     (absorb_flush_i),
      .wake_i             (wake_i),
      .decision_hit_o     (decision_hit_o),
      .decision_tracker_o (decision_tracker_o),
      .decision_victim_o  (decision_victim_o),
      .decision_o         (decision_o),
      .direct_job_valid_o (direct_job_valid_o),
      .direct_job_o       (direct_job_o),
      .direct_read_valid_o(direct_read_valid_o),
      .direct_read_o      (direct_read_o)
  );

  `SPH_ASSERT(lookup_in_range_a, lk_rsp_valid_i |-> lk_rsp_i.hid < hid_t'(NUM_HOME_IDS), clk_i,
              rst_ni)
  `SPH_ASSERT(victim_lookup_for_tracker_a, (lk_rsp_valid_i && lookup_victim) |-> lookup_ours,
              clk_i, rst_ni)

endmodule
