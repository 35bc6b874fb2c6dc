// Random traffic within the resend proof's environment rules, so the same
// properties run as concurrent assertions in the simulator
module sph_resend_sim_tb;
  import sph_cfg_pkg::*;
  import sph_pkg::*;

  localparam int unsigned CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic send_valid;
  req_op_e send_op;
  agent_t send_src;
  logic send_resend;
  logic spec_enable;
  logic lane_ready;
  logic stall;
  logic err_hold;
  logic hz_busy;
  logic spec_ready;
  logic [NUM_TRACKERS-1:0] trk_release;
  logic io_valid;
  logic io_write;
  logic retry_pop;
  logic resend_pop;

  always #5 clk = ~clk;

  sph_resend_formal u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .send_valid_i (send_valid),
      .send_op_i    (send_op),
      .send_src_i   (send_src),
      .send_resend_i(send_resend),
      .spec_enable_i(spec_enable),
      .lane_ready_i (lane_ready),
      .stall_i      (stall),
      .err_hold_i   (err_hold),
      .hz_busy_i    (hz_busy),
      .spec_ready_i (spec_ready),
      .trk_release_i(trk_release),
      .io_valid_i   (io_valid),
      .io_write_i   (io_write),
      .retry_pop_i  (retry_pop),
      .resend_pop_i (resend_pop)
  );

  // Events seen, so that a quiet run cannot pass
  int unsigned retries = 0;
  int unsigned resends = 0;
  int unsigned kept_used = 0;
  int unsigned kept_straight = 0;
  int unsigned park_full = 0;
  int unsigned bad_resends = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.retry_out) retries++;
      if (u_harness.resend_out) resends++;
      if (u_harness.kept_use_valid) kept_used++;
      if (u_harness.kept_use_valid && !u_harness.park_push) kept_straight++;
      if (int'(u_harness.park_used) == PARK_ENTRIES) park_full++;
      if (u_harness.head_pop && u_harness.head_q.resend && u_harness.head_q.op > REQ_ATOMIC) begin
        bad_resends++;
      end
    end
  end

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Stimulus is set on the falling edge from the agent model's state
  int unsigned load_pct = 60;

  task automatic drive(int cycle);
    agent_t src;

    send_valid = 1'b0;
    send_resend = 1'b0;
    src = agent_t'($urandom_range(NUM_AGENTS - 1));
    send_src = src;
    send_op = REQ_FETCH_SHARED;
    if (!u_harness.head_valid_q && chance(load_pct)) begin
      if (u_harness.grants_q[src] != '0 && chance(60)) begin
        send_valid = 1'b1;
        send_resend = 1'b1;
        if (chance(10)) begin
          send_op = req_op_e'($urandom_range(7, 5));
        end else begin
          send_op = chance(50) ? REQ_FETCH_OWNED : REQ_UPGRADE;
        end
      end else if (u_harness.refusals_q[src] < u_harness.MAX_OPEN_REFUSALS) begin
        send_valid = 1'b1;
        send_op = chance(3) ? req_op_e'(3'd6) : req_op_e'($urandom_range(2));
      end
    end

    spec_enable = chance(80);
    lane_ready = chance(90);
    stall = chance(3);
    err_hold = chance(20);
    hz_busy = chance(30);
    spec_ready = chance(70);
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      trk_release[t] = u_harness.busy_q[t] && chance(8);
    end
    if (!u_harness.io_waiting_q) begin
      io_valid = chance(10);
      io_write = chance(50);
    end
    retry_pop = chance(60);
    resend_pop = chance(60);
  endtask

  task automatic quiet_inputs();
    send_valid = 1'b0;
    send_op = REQ_FETCH_SHARED;
    send_src = '0;
    send_resend = 1'b0;
    spec_enable = 1'b0;
    lane_ready = 1'b0;
    stall = 1'b0;
    err_hold = 1'b0;
    hz_busy = 1'b0;
    spec_ready = 1'b0;
    trk_release = '0;
    io_valid = 1'b0;
    io_write = 1'b0;
    retry_pop = 1'b0;
    resend_pop = 1'b0;
  endtask

  task automatic lighten();
    load_pct = 30;
  endtask

  task automatic report();
    $display("resend sim: %0d cycles, %0d retries, %0d resend grants, %0d kept entries used",
             CYCLES, retries, resends, kept_used);
    $display("resend sim: %0d resends straight on, %0d cycles with the park full", kept_straight,
             park_full);
    $display("resend sim: %0d resends with an unused op code", bad_resends);
  endtask

  function automatic logic events_seen();
    return retries != 0 && resends != 0 && kept_used != 0 && kept_straight != 0 && park_full != 0 &&
        bad_resends != 0;
  endfunction

`include "sph_formal_sim_run.svh"

endmodule
