// Snoop issue. Jobs from the trackers and the back-invalidation slots queue up,
// and the head job, held in a register, sends one flit per target bit a cycle
// while the link is up and a credit is held. The next job loads in the cycle the
// last flit goes, and a job that finds the unit idle skips the queue. A slot job
// that had to wait takes the next free place ahead of the trackers. A forward
// that still needs its done-ack name takes the table's offer as it is sent.
module sph_snoop
  import sph_cfg_pkg::*;
  import sph_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,

    input  logic     job_valid_i,
    output logic     job_ready_o,
    input  snp_job_t job_i,
    input  logic     job_name_due_i,

    input  logic     bi_job_valid_i,
    output logic     bi_job_ready_o,
    input  snp_job_t bi_job_i,

    // Done-ack name of a forward, chosen as it goes
    input  logic       name_valid_i,
    input  done_ack_t  name_i,
    output logic       name_send_o,
    output logic       name_bind_o,
    output tracker_t   name_tracker_o,
    output line_addr_t name_line_o,

    output logic      snp_valid_o,
    output snp_flit_t snp_flit_o,
    input  logic      snp_credit_i
);

  `include "sph_assert.svh"

  localparam int unsigned JOB_W = $bits(snp_job_t) + 1;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

  logic                      head_valid_q;
  snp_job_t                  head_q;
  logic                      head_due_q;
  logic                      queue_due;
  logic       [CREDIT_W-1:0] credit_q;
  logic                      queue_full;
  logic                      queue_empty;
  logic                      queue_push;
  logic                      queue_pop;
  logic       [   JOB_W-1:0] queue_data;
  logic       [ COUNT_W-1:0] queue_count;
  snp_job_t                  queue_head;
  agent_vec_t                at_or_above;
  agent_vec_t                lowest;
  agent_vec_t                remaining;
  agent_t                    destination;
  logic                      send;
  logic                      advance;
  logic                      bypass;
  logic                      space;
  logic                      bi_turn_q;
  logic                      job_take;
  logic                      bi_job_take;
  logic                      new_valid;
  snp_job_t                  new_job;
  logic                      new_due;
  hid_t                      ack_hid;

  // Next target, by a prefix fill rather than the carry chain of x & -x
  always_comb begin
    at_or_above = head_q.targets;
    for (int distance = 1; distance < NUM_AGENTS; distance = distance * 2) begin
      at_or_above = at_or_above | (at_or_above << distance);
    end
  end

  assign lowest = head_q.targets & ~(at_or_above << 1);
  assign remaining = head_q.targets & ~lowest;

  always_comb begin
    destination = '0;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      destination = destination | (lowest[a] ? agent_t'(a) : '0);
    end
  end

  assign send = head_valid_q && link_up_i && (credit_q != '0);
  assign advance = !head_valid_q || (send && remaining == '0);

  // Job sources. A slot job waits one cycle for its turn and then goes ahead
  // of the trackers, so slot readiness never depends on a tracker request.
  // A slot job is held until taken, so on its turn it is still offered and
  // the turn flop alone holds the trackers off. That keeps the slot arbiter
  // out of the tracker job path.
  assign space = !queue_full;
  assign bi_job_ready_o = space && bi_turn_q;
  assign job_ready_o = space && !bi_turn_q;
  assign bi_job_take = bi_job_valid_i && bi_job_ready_o;
  assign job_take = job_valid_i && job_ready_o;
  assign new_valid = job_take || bi_job_take;
  assign new_job = bi_job_take ? bi_job_i : job_i;
  assign new_due = !bi_job_take && job_name_due_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bi_turn_q <= 1'b0;
    end else begin
      bi_turn_q <= bi_job_valid_i && !bi_job_take;
    end
  end

  // Job queue
  assign bypass = advance && queue_empty && new_valid;
  assign queue_push = new_valid && !bypass;
  assign queue_pop = advance && !queue_empty;
  assign {queue_due, queue_head} = queue_data;

  sph_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (queue_push),
      .data_i ({new_due, new_job}),
      .full_o (queue_full),
      .pop_i  (queue_pop),
      .data_o (queue_data),
      .empty_o(queue_empty),
      .count_o(queue_count)
  );

  // Head job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_q <= '0;
      head_due_q <= 1'b0;
    end else if (advance) begin
      head_valid_q <= queue_pop || bypass;
      if (queue_pop) begin
        head_q <= queue_head;
        head_due_q <= queue_due;
      end else if (bypass) begin
        head_q <= new_job;
        head_due_q <= new_due;
      end
    end else if (send) begin
      head_q.targets <= remaining;
    end
  end

  // Link credits restart from zero at link-up
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (!link_up_i) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + CREDIT_W'(snp_credit_i) - CREDIT_W'(send);
    end
  end

  // A forward has a single target, so its one flit names the entry, or the
  // tracker when no entry is offered
  assign name_send_o = send && head_due_q;
  assign name_bind_o = name_send_o && name_valid_i;
  assign name_tracker_o = tracker_t'(head_q.hid);
  assign name_line_o = head_q.line;
  assign ack_hid = (head_due_q && name_valid_i) ? hid_t'(DONE_ACK_HID_BASE + int'(name_i)) :
      head_q.ack_hid;

  assign snp_valid_o = send;
  assign snp_flit_o = '{
          op: head_q.op,
          dst: destination,
          hid: head_q.hid,
          ack_hid: ack_hid,
          line: head_q.line,
          requester: head_q.requester,
          requester_txn: head_q.requester_txn
      };

  `SPH_ASSERT(due_single_target_a, (head_valid_q && head_due_q) |-> $onehot(head_q.targets), clk_i,
              rst_ni)
  `SPH_ASSERT(due_from_tracker_a, (head_valid_q && head_due_q) |-> hid_is_tracker(head_q.hid),
              clk_i, rst_ni)
  `SPH_ASSERT(job_has_target_a, job_valid_i |-> job_i.targets != '0, clk_i, rst_ni)
  `SPH_ASSERT(bi_job_has_target_a, bi_job_valid_i |-> bi_job_i.targets != '0, clk_i, rst_ni)
  `SPH_ASSERT(one_source_a, !(job_take && bi_job_take), clk_i, rst_ni)
  `SPH_ASSERT(bi_turn_offered_a, bi_turn_q |-> bi_job_valid_i, clk_i, rst_ni)
  `SPH_ASSERT(head_has_target_a, head_valid_q |-> head_q.targets != '0, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(job_stable_a, job_valid_i, job_ready_o, job_i, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(bi_job_stable_a, bi_job_valid_i, bi_job_ready_o, bi_job_i, clk_i, rst_ni)
  // Fairness: neither source is passed over twice in a row while there is space
  `SPH_ASSERT(bi_job_fair_a, (bi_job_valid_i && !bi_job_take && space) |=> bi_job_take || !space,
              clk_i, rst_ni)
  `SPH_ASSERT(job_fair_a, (job_valid_i && bi_job_take) |=> !bi_job_take, clk_i, rst_ni)
  `SPH_ASSERT(credit_no_wrap_a, !(snp_credit_i && !send && credit_q == '1), clk_i, rst_ni)
  `SPH_ASSERT(credit_only_when_up_a, !link_up_i |-> !snp_credit_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(snp_valid_known_a, snp_valid_o, clk_i, rst_ni)
  `SPH_ASSERT(queue_count_a, queue_count <= COUNT_W'(QUEUE_DEPTH), clk_i, rst_ni)

endmodule
