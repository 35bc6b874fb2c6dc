// Random legal traffic on the ingress proof top, so the same properties run as
// concurrent assertions in the simulator
module sph_ingress_sim_tb;
  import sph_cfg_pkg::*;
  import sph_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned LINK_DOWN_CYCLES = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic link_up;
  logic spec_enable;
  logic req_valid;
  req_op_e req_op;
  agent_t req_src;
  logic req_resend;
  logic rsp_in_valid;
  logic dat_in_valid;
  din_op_e dat_op;
  agent_t dat_src;
  hid_t dat_hid;
  state_e dat_state;
  logic dat_beat;
  logic [NUM_TRACKERS-1:0] trk_release;
  logic lane_ready;
  logic spec_ready;
  logic wb_free_valid;
  wb_t wb_free_entry;
  logic hz_r_busy;
  logic r_stall;
  logic hz_e_busy;
  hid_t hz_e_hid;
  logic io_valid;
  logic io_write;
  logic ctl_ready;

  always #5 clk = ~clk;

  sph_ingress_formal u_harness (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .link_up_i      (link_up),
      .spec_enable_i  (spec_enable),
      .req_valid_i    (req_valid),
      .req_op_i       (req_op),
      .req_src_i      (req_src),
      .req_resend_i   (req_resend),
      .rsp_in_valid_i (rsp_in_valid),
      .dat_in_valid_i (dat_in_valid),
      .dat_op_i       (dat_op),
      .dat_src_i      (dat_src),
      .dat_hid_i      (dat_hid),
      .dat_state_i    (dat_state),
      .dat_beat_i     (dat_beat),
      .trk_release_i  (trk_release),
      .lane_ready_i   (lane_ready),
      .spec_ready_i   (spec_ready),
      .wb_free_valid_i(wb_free_valid),
      .wb_free_entry_i(wb_free_entry),
      .hz_r_busy_i    (hz_r_busy),
      .r_stall_i      (r_stall),
      .hz_e_busy_i    (hz_e_busy),
      .hz_e_hid_i     (hz_e_hid),
      .io_valid_i     (io_valid),
      .io_write_i     (io_write),
      .ctl_ready_i    (ctl_ready)
  );

  // Events seen, so that a quiet run cannot pass
  int unsigned retries = 0;
  int unsigned resends = 0;
  int unsigned kept_used = 0;
  int unsigned io_turns = 0;
  int unsigned park_full = 0;
  int unsigned longest_waits = 0;
  int unsigned credits_returned = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.retry_out) retries++;
      if (u_harness.resend_out) resends++;
      if (u_harness.resend_taken) kept_used++;
      if (u_harness.io_turn) io_turns++;
      if (u_harness.park_full) park_full++;
      if (u_harness.longest_wait_granted) longest_waits++;
      if (u_harness.req_credit) credits_returned++;
    end
  end

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Stimulus is set on the falling edge from the partner model's state
  int unsigned link_delay;
  logic data_beat1_due = 1'b0;
  int unsigned load_pct = 50;

  task automatic drive(int cycle);
    agent_t src;

    link_up = link_up || (link_delay == 0);
    if (link_delay != 0) link_delay--;
    spec_enable = chance(80);

    // Requests: a resend only for a grant received, a new one while few refusals are open
    req_valid = 1'b0;
    req_resend = 1'b0;
    src = agent_t'($urandom_range(NUM_AGENTS - 1));
    req_src = src;
    req_op = REQ_FETCH_SHARED;
    if (link_up && u_harness.req_credits_q != '0 && chance(load_pct)) begin
      if (u_harness.grants_q[src] != '0 && chance(60)) begin
        req_valid = 1'b1;
        req_resend = 1'b1;
        if (chance(10)) begin
          req_op = req_op_e'($urandom_range(7, 5));
        end else begin
          req_op = chance(50) ? REQ_FETCH_SHARED : REQ_FETCH_OWNED;
        end
      end else if (chance(20)) begin
        req_valid = 1'b1;
        req_op = REQ_DROP;
      end else if (u_harness.refusals_q[src] < u_harness.MAX_OPEN_REFUSALS) begin
        req_valid = 1'b1;
        req_op = chance(3) ? req_op_e'(3'd7) : req_op_e'($urandom_range(4));
        if (req_op == REQ_DROP) req_op = REQ_UPGRADE;
      end
    end

    rsp_in_valid = link_up && u_harness.rsp_credits_q != '0 && chance(30);

    // Data packets: two beats in consecutive cycles
    dat_in_valid = 1'b0;
    if (data_beat1_due) begin
      dat_in_valid = 1'b1;
      dat_beat = 1'b1;
      data_beat1_due = 1'b0;
    end else if (link_up && u_harness.dat_credits_q >= 2 && chance(15)) begin
      dat_in_valid = 1'b1;
      dat_beat = 1'b0;
      dat_op = chance(50) ? DIN_FLUSH : DIN_SNOOP_DATA;
      dat_src = agent_t'($urandom_range(NUM_AGENTS - 1));
      dat_hid = hid_t'($urandom_range(DONE_ACK_HID_BASE - 1));
      dat_state = chance(50) ? ST_M : ST_S;
      data_beat1_due = 1'b1;
    end

    for (int t = 0; t < NUM_TRACKERS; t++) begin
      trk_release[t] = u_harness.busy_q[t] && chance(8);
    end

    lane_ready = chance(90);
    spec_ready = chance(70);
    wb_free_valid = chance(80);
    wb_free_entry = wb_t'($urandom_range(WB_ENTRIES - 1));
    hz_r_busy = chance(30);
    r_stall = chance(3);
    hz_e_busy = chance(40);
    hz_e_hid = hid_t'($urandom_range(NUM_HOME_IDS - 1));

    if (!u_harness.io_waiting_q) begin
      io_valid = chance(10);
      io_write = chance(50);
    end

    ctl_ready = chance(70);
  endtask

  task automatic quiet_inputs();
    link_up = 1'b0;
    spec_enable = 1'b0;
    req_valid = 1'b0;
    req_op = REQ_FETCH_SHARED;
    req_src = '0;
    req_resend = 1'b0;
    rsp_in_valid = 1'b0;
    dat_in_valid = 1'b0;
    dat_op = DIN_FLUSH;
    dat_src = '0;
    dat_hid = '0;
    dat_state = ST_I;
    dat_beat = 1'b0;
    trk_release = '0;
    lane_ready = 1'b0;
    spec_ready = 1'b0;
    wb_free_valid = 1'b0;
    wb_free_entry = '0;
    hz_r_busy = 1'b0;
    r_stall = 1'b0;
    hz_e_busy = 1'b0;
    hz_e_hid = '0;
    io_valid = 1'b0;
    io_write = 1'b0;
    ctl_ready = 1'b0;
    data_beat1_due = 1'b0;
    link_delay = LINK_DOWN_CYCLES;
  endtask

  task automatic lighten();
    load_pct = 25;
  endtask

  task automatic report();
    $display("ingress sim: %0d cycles, %0d retries, %0d resend grants, %0d kept entries used,",
             CYCLES, retries, resends, kept_used);
    $display("ingress sim: %0d bridge turns against the park, %0d cycles with the park full,",
             io_turns, park_full);
    $display("ingress sim: %0d grants after the longest wait, %0d request credits", longest_waits,
             credits_returned);
  endtask

  function automatic logic events_seen();
    return retries != 0 && resends != 0 && kept_used != 0 && io_turns != 0 && park_full != 0 &&
        longest_waits != 0 && credits_returned != 0;
  endfunction

`include "sph_formal_sim_run.svh"

endmodule
