// Outbound ports of the trackers, each shared by a round-robin arbiter. The
// decided tracker's first snoop job and memory read skip the arbiters when
// their port is free and holds no stalled grant, so a cycle 4 decision puts
// them out in cycle 5. Other memory reads are picked a cycle ahead into a
// register, so the read port's valid and payload leave from flops.
module sph_engine_ports
  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_engine_pkg::*;
#(
    localparam int unsigned N = NUM_TRACKERS
) (
    input logic clk_i,
    input logic rst_ni,

    // Trackers
    input line_addr_t         line_i      [N],
    input way_t               way_i       [N],
    input logic       [N-1:0] way_valid_i,
    input done_ack_t          entry_i     [N],
    input txn_t               txn_i       [N],
    input logic       [N-1:0] ack_named_i,
    input logic       [N-1:0] absorb_hit_i,

    // Decision stage
    input tracker_t decision_tracker_i,
    input logic     direct_job_valid_i,
    input snp_job_t direct_job_i,
    input logic     direct_read_valid_i,
    input mem_rd_t  direct_read_i,

    // Lookup again
    input  logic       [N-1:0] relk_req_i,
    output logic       [N-1:0] relk_accept_o,
    output logic               relk_valid_o,
    input  logic               relk_ready_i,
    output sf_lookup_t         relk_o,

    // Hand-off of a line to its done-ack entry
    input  logic      [N-1:0] handoff_req_i,
    output logic      [N-1:0] handoff_accept_o,
    output logic              handoff_valid_o,
    output tracker_t          handoff_tracker_o,
    output logic      [N-1:0] handoff_trackers_o,
    output done_ack_t         handoff_entry_o,
    output logic              handoff_way_valid_o,
    output way_t              handoff_way_o,

    // Memory reads and writes
    input  logic         [N-1:0] rd_req_i,
    output logic         [N-1:0] rd_accept_o,
    output logic                 rd_valid_o,
    input  logic                 rd_ready_i,
    output mem_rd_t              rd_o,
    input  logic         [N-1:0] mw_req_i,
    input  line_modify_e         mw_modify_i      [N],
    input  logic         [N-1:0] mw_full_i,
    input  logic         [N-1:0] mw_stash_i,
    output logic         [N-1:0] mw_accept_o,
    output logic                 mw_valid_o,
    input  logic                 mw_ready_i,
    output mem_wr_t              mw_o,
    input  logic                 mw_done_valid_i,
    input  tracker_t             mw_done_tracker_i,
    input  logic         [N-1:0] io_write_i,
    output logic                 io_done_valid_o,
    output txn_t                 io_done_txn_o,

    // Snoop jobs, to the snoop unit
    input  logic     [N-1:0] job_req_i,
    input  snp_job_t         job_i         [N],
    output logic     [N-1:0] job_accept_o,
    output logic             job_valid_o,
    input  logic             job_ready_i,
    output snp_job_t         job_o,
    output logic             job_name_due_o,
    // Read only by an assertion
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [N-1:0] free_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Completions
    input  logic      [N-1:0] comp_req_i,
    input  comp_req_t         comp_i         [N],
    output logic      [N-1:0] comp_accept_o,
    output logic              comp_valid_o,
    input  logic              comp_ready_i,
    output comp_req_t         comp_o,
    output logic              comp_named_o,
    output logic      [N-1:0] comp_trackers_o,

    // Speculative reads left unused
    input  logic [                N-1:0] spec_dropped_i,
    input  logic [                N-1:0] release_accept_i,
    output logic [SPEC_DROP_COUNT_W-1:0] spec_dropped_count_o,

    // Stash ends and counts
    input  logic [N-1:0] stash_end_req_i,
    output logic [N-1:0] stash_end_accept_o,
    input  wb_t          stash_end_entry_i [N],
    output logic         stash_end_valid_o,
    output wb_t          stash_end_entry_o,
    input  logic [N-1:0] stash_accepted_i,
    input  logic [N-1:0] stash_declined_i,
    input  logic         stash_dropped_i,
    output logic         stash_accepted_o,
    output logic         stash_declined_o,
    output logic         stash_dropped_o
);

  `include "sph_assert.svh"

  logic     [N-1:0] decided_bit;
  logic             direct_job_go;
  logic             direct_read_go;
  logic             job_stalled_q;
  logic             rd_stalled_q;
  tracker_t         relk_index;
  tracker_t         mw_index;
  tracker_t         job_index;
  logic     [N-1:0] relk_pick;
  logic     [N-1:0] mw_pick;
  logic     [N-1:0] job_pick;
  logic     [N-1:0] comp_pick;
  logic     [N-1:0] handoff_pick;
  logic     [N-1:0] stash_end_pick;
  // Payloads go by the one-hot picks
  /* verilator lint_off UNUSEDSIGNAL */
  tracker_t         comp_index;
  tracker_t         stash_end_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             handoff_grant_valid;
  tracker_t         handoff_index;

  // Direct path of the decision
  assign decided_bit = N'(1) << decision_tracker_i;
  assign direct_job_go = direct_job_valid_i && job_ready_i && !job_stalled_q;
  assign direct_read_go = direct_read_valid_i && rd_ready_i && !rd_stalled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_stalled_q <= 1'b0;
      rd_stalled_q  <= 1'b0;
    end else begin
      job_stalled_q <= job_valid_o && !job_ready_i;
      rd_stalled_q  <= rd_valid_o && !rd_ready_i;
    end
  end

  // Lookup again
  sph_engine_arb #(
      .N(N)
  ) u_relk_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_i       (relk_req_i),
      .priority_valid_i(1'b0),
      .priority_index_i('0),
      .ready_i         (relk_ready_i),
      .valid_o         (relk_valid_o),
      .index_o         (relk_index),
      .pick_o          (relk_pick),
      .accept_o        (relk_accept_o)
  );

  // Payloads are picked by the one-hot grant, which keeps the index's encode
  // and decode off the paths from the arbiters
  line_addr_t relk_line;

  always_comb begin
    relk_line = '0;
    for (int t = 0; t < N; t++) begin
      relk_line = relk_line | (relk_pick[t] ? line_i[t] : '0);
    end
  end

  assign relk_o = '{hid: hid_t'(relk_index), line: relk_line, alloc: 1'b1, stash: 1'b0};

  // Hand-off of a line to its done-ack entry, registered and dropped on an
  // absorb in the grant cycle as a release is
  logic              handoff_valid_q;
  tracker_t          handoff_tracker_q;
  logic      [N-1:0] handoff_trackers_q;
  done_ack_t         handoff_entry_q;
  logic              handoff_way_valid_q;
  way_t              handoff_way_q;

  sph_engine_arb #(
      .N(N)
  ) u_handoff_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_i       (handoff_req_i),
      .priority_valid_i(1'b0),
      .priority_index_i('0),
      .ready_i         (1'b1),
      .valid_o         (handoff_grant_valid),
      .index_o         (handoff_index),
      .pick_o          (handoff_pick),
      .accept_o        (handoff_accept_o)
  );

  done_ack_t handoff_entry;
  way_t      handoff_way;

  always_comb begin
    handoff_entry = '0;
    handoff_way   = '0;
    for (int t = 0; t < N; t++) begin
      handoff_entry = handoff_entry | (handoff_pick[t] ? entry_i[t] : '0);
      handoff_way   = handoff_way | (handoff_pick[t] ? way_i[t] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handoff_valid_q <= 1'b0;
      handoff_tracker_q <= '0;
      handoff_trackers_q <= '0;
      handoff_entry_q <= '0;
      handoff_way_valid_q <= 1'b0;
      handoff_way_q <= '0;
    end else begin
      handoff_valid_q <= handoff_grant_valid && ((handoff_pick & absorb_hit_i) == '0);
      handoff_tracker_q <= handoff_index;
      handoff_trackers_q <= ((handoff_pick & absorb_hit_i) == '0) ? handoff_pick : '0;
      handoff_entry_q <= handoff_entry;
      handoff_way_valid_q <= (handoff_pick & way_valid_i) != '0;
      handoff_way_q <= handoff_way;
    end
  end

  assign handoff_valid_o = handoff_valid_q;
  assign handoff_tracker_o = handoff_tracker_q;
  assign handoff_trackers_o = handoff_trackers_q;
  assign handoff_entry_o = handoff_entry_q;
  assign handoff_way_valid_o = handoff_way_valid_q;
  assign handoff_way_o = handoff_way_q;

  // Memory reads. A picked read waits in the held register while the port
  // stalls or a direct read goes, and its tracker is accepted when it leaves.
  logic     [N-1:0] rd_candidate;
  logic     [N-1:0] rd_pick;
  logic     [N-1:0] rd_pick_onehot;
  logic             rd_pick_valid;
  tracker_t         rd_pick_index;
  logic             rd_load;
  logic             rd_held_go;
  logic             rd_held_valid_q;
  logic     [N-1:0] rd_held_bit_q;
  mem_rd_t          rd_held_q;

  assign rd_held_go = rd_held_valid_q && rd_ready_i && !direct_read_go;
  assign rd_load = !rd_held_valid_q || rd_held_go;
  assign rd_candidate = rd_req_i & ~rd_held_bit_q & ~(direct_read_go ? decided_bit : '0);

  sph_engine_arb #(
      .N(N)
  ) u_rd_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_i       (rd_candidate),
      .priority_valid_i(1'b0),
      .priority_index_i('0),
      .ready_i         (rd_load),
      .valid_o         (rd_pick_valid),
      .index_o         (rd_pick_index),
      .pick_o          (rd_pick_onehot),
      .accept_o        (rd_pick)
  );

  line_addr_t rd_pick_line;

  always_comb begin
    rd_pick_line = '0;
    for (int t = 0; t < N; t++) begin
      rd_pick_line = rd_pick_line | (rd_pick_onehot[t] ? line_i[t] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_held_valid_q <= 1'b0;
      rd_held_bit_q   <= '0;
      rd_held_q       <= '0;
    end else if (rd_load) begin
      rd_held_valid_q <= rd_pick_valid;
      rd_held_bit_q   <= rd_pick;
      rd_held_q       <= '{tracker: rd_pick_index, line: rd_pick_line};
    end
  end

  assign rd_valid_o = direct_read_go || rd_held_valid_q;
  assign rd_o = direct_read_go ? direct_read_i : rd_held_q;
  assign rd_accept_o = (direct_read_go ? decided_bit : '0) | (rd_held_go ? rd_held_bit_q : '0);

  sph_engine_arb #(
      .N(N)
  ) u_mw_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_i       (mw_req_i),
      .priority_valid_i(1'b0),
      .priority_index_i('0),
      .ready_i         (mw_ready_i),
      .valid_o         (mw_valid_o),
      .index_o         (mw_index),
      .pick_o          (mw_pick),
      .accept_o        (mw_accept_o)
  );

  // The strobe is all ones unless an I/O write has no owner data in the slot,
  // and then only the bridge's bytes are written
  line_addr_t   mw_line;
  line_modify_e mw_modify;
  txn_t         mw_txn;

  always_comb begin
    mw_line   = '0;
    mw_modify = line_modify_e'('0);
    mw_txn    = '0;
    for (int t = 0; t < N; t++) begin
      mw_line   = mw_line | (mw_pick[t] ? line_i[t] : '0);
      mw_modify = line_modify_e'(mw_modify | (mw_pick[t] ? mw_modify_i[t] : '0));
      mw_txn    = mw_txn | (mw_pick[t] ? txn_i[t] : '0);
    end
  end

  assign mw_o = '{
          tracker: mw_index,
          line: mw_line,
          strobe: ((mw_pick & mw_full_i) != '0) ? '1 : '0,
          modify: mw_modify,
          txn: mw_txn,
          stash: (mw_pick & mw_stash_i) != '0
      };

  // An I/O write's response may go once its line is in the write-back buffer,
  // which comes after every answer
  logic io_done_valid_q;
  txn_t io_done_txn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_done_valid_q <= 1'b0;
      io_done_txn_q   <= '0;
    end else begin
      io_done_valid_q <= mw_done_valid_i && io_write_i[mw_done_tracker_i];
      io_done_txn_q   <= txn_i[mw_done_tracker_i];
    end
  end

  assign io_done_valid_o = io_done_valid_q;
  assign io_done_txn_o   = io_done_txn_q;

  // Snoop jobs. A forward from a tracker that has not yet named its done-ack
  // target names a free entry as it is sent, or the tracker when none is free.
  // The direct job asks as the arbiter's priority requester, so the port's
  // ready reaches neither the round robin nor the index of the payload mux.
  tracker_t job_tracker;

  sph_engine_arb #(
      .N(N)
  ) u_job_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_i       (job_req_i),
      .priority_valid_i(direct_job_go),
      .priority_index_i(decision_tracker_i),
      .ready_i         (job_ready_i),
      .valid_o         (job_valid_o),
      .index_o         (job_index),
      .pick_o          (job_pick),
      .accept_o        (job_accept_o)
  );

  snp_job_t job_picked;

  always_comb begin
    job_picked = '0;
    for (int t = 0; t < N; t++) begin
      job_picked = job_picked | (job_pick[t] ? job_i[t] : '0);
    end
  end

  assign job_tracker = direct_job_go ? decision_tracker_i : job_index;
  assign job_o = direct_job_go ? direct_job_i : job_picked;
  assign job_name_due_o = (job_o.op inside {SNP_FWD_SHARED, SNP_FWD_OWNED}) &&
      !(direct_job_go ? ack_named_i[decision_tracker_i] : ((job_pick & ack_named_i) != '0));

  // Completions, named the same way
  sph_engine_arb #(
      .N(N)
  ) u_comp_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_i       (comp_req_i),
      .priority_valid_i(1'b0),
      .priority_index_i('0),
      .ready_i         (comp_ready_i),
      .valid_o         (comp_valid_o),
      .index_o         (comp_index),
      .pick_o          (comp_pick),
      .accept_o        (comp_accept_o)
  );

  always_comb begin
    comp_o = '0;
    for (int t = 0; t < N; t++) begin
      comp_o = comp_o | (comp_pick[t] ? comp_i[t] : '0);
    end
  end

  assign comp_named_o = (comp_pick & ack_named_i) != '0;
  assign comp_trackers_o = comp_pick;

  // Speculative reads left unused. A tracker lets its line go only on a
  // release or hand-off grant, and each port grants one tracker a cycle.
  logic [SPEC_DROP_COUNT_W-1:0] spec_dropped_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_dropped_count_q <= '0;
    end else begin
      spec_dropped_count_q <= SPEC_DROP_COUNT_W'(|(spec_dropped_i & release_accept_i)) +
          SPEC_DROP_COUNT_W'(|(spec_dropped_i & handoff_accept_o));
    end
  end

  assign spec_dropped_count_o = spec_dropped_count_q;

  // End of a declined stash, one a cycle, registered on the way out
  logic stash_end_grant;
  logic stash_end_valid_q;
  wb_t  stash_end_entry_q;

  sph_engine_arb #(
      .N(N)
  ) u_stash_end_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_i       (stash_end_req_i),
      .priority_valid_i(1'b0),
      .priority_index_i('0),
      .ready_i         (1'b1),
      .valid_o         (stash_end_grant),
      .index_o         (stash_end_index),
      .pick_o          (stash_end_pick),
      .accept_o        (stash_end_accept_o)
  );

  wb_t stash_end_entry;

  always_comb begin
    stash_end_entry = '0;
    for (int t = 0; t < N; t++) begin
      stash_end_entry = stash_end_entry | (stash_end_pick[t] ? stash_end_entry_i[t] : '0);
    end
  end

  // Stash answers come one a cycle on the response link, and one decision
  // a cycle may drop a stash
  logic stash_accepted_q;
  logic stash_declined_q;
  logic stash_dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stash_end_valid_q <= 1'b0;
      stash_end_entry_q <= '0;
      stash_accepted_q  <= 1'b0;
      stash_declined_q  <= 1'b0;
      stash_dropped_q   <= 1'b0;
    end else begin
      stash_end_valid_q <= stash_end_grant;
      stash_end_entry_q <= stash_end_entry;
      stash_accepted_q  <= |stash_accepted_i;
      stash_declined_q  <= |stash_declined_i;
      stash_dropped_q   <= stash_dropped_i;
    end
  end

  assign stash_end_valid_o = stash_end_valid_q;
  assign stash_end_entry_o = stash_end_entry_q;
  assign stash_accepted_o  = stash_accepted_q;
  assign stash_declined_o  = stash_declined_q;
  assign stash_dropped_o   = stash_dropped_q;

  // Handshakes and invariants
  `SPH_ASSERT_STABLE(relk_stable_a, relk_valid_o, relk_ready_i, relk_o, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(rd_stable_a, rd_valid_o, rd_ready_i, rd_o, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(mw_stable_a, mw_valid_o, mw_ready_i, mw_o, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(comp_stable_a, comp_valid_o, comp_ready_i, comp_o, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(job_stable_a, job_valid_o, job_ready_i, job_o, clk_i, rst_ni)
  `SPH_ASSERT(job_not_free_a, job_valid_o |-> !free_i[job_tracker], clk_i, rst_ni)
  `SPH_ASSERT(spec_dropped_on_grant_a,
              (spec_dropped_i & ~(release_accept_i | handoff_accept_o)) == '0, clk_i, rst_ni)
  `SPH_ASSERT(rd_held_asks_a, rd_held_valid_q |-> (rd_req_i & rd_held_bit_q) != '0, clk_i, rst_ni)
  `SPH_ASSERT(rd_held_bit_a, rd_held_bit_q == (rd_held_valid_q ? (N'(1) << rd_held_q.tracker) : '0),
              clk_i, rst_ni)
  `SPH_ASSERT(direct_read_not_asked_a, direct_read_go |-> (rd_req_i & decided_bit) == '0, clk_i,
              rst_ni)
  `SPH_ASSERT_ONEHOT0(rd_accept_onehot_a, rd_accept_o, clk_i, rst_ni)
  `SPH_ASSERT_ONEHOT0(stash_answer_one_a, stash_accepted_i | stash_declined_i, clk_i, rst_ni)

endmodule
