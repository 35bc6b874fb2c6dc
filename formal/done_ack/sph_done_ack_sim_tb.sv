// Random legal traffic on the done-ack proof top, so the same properties run
// as concurrent assertions in the simulator
module sph_done_ack_sim_tb;
  import sph_cfg_pkg::*;
  import sph_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned E = NUM_DONE_ACKS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dat_send;
  tracker_t dat_tracker;
  logic dat_line;
  agent_t dat_agent;
  logic rsp_send;
  tracker_t rsp_tracker;
  logic rsp_line;
  agent_t rsp_agent;
  logic snp_send;
  tracker_t snp_tracker;
  logic snp_line;
  agent_t snp_agent;
  logic handoff_valid;
  done_ack_t handoff_entry;
  logic handoff_way_valid;
  logic ack_valid;
  done_ack_t ack_entry;
  rin_op_e ack_op;
  agent_t ack_agent;
  logic wr_ready;
  logic wr_done;
  done_ack_t wr_done_entry;
  logic release_ready;

  always #5 clk = ~clk;

  sph_done_ack_formal u_harness (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .dat_send_i         (dat_send),
      .dat_tracker_i      (dat_tracker),
      .dat_line_i         (dat_line),
      .dat_agent_i        (dat_agent),
      .rsp_send_i         (rsp_send),
      .rsp_tracker_i      (rsp_tracker),
      .rsp_line_i         (rsp_line),
      .rsp_agent_i        (rsp_agent),
      .snp_send_i         (snp_send),
      .snp_tracker_i      (snp_tracker),
      .snp_line_i         (snp_line),
      .snp_agent_i        (snp_agent),
      .handoff_valid_i    (handoff_valid),
      .handoff_entry_i    (handoff_entry),
      .handoff_way_valid_i(handoff_way_valid),
      .ack_valid_i        (ack_valid),
      .ack_entry_i        (ack_entry),
      .ack_op_i           (ack_op),
      .ack_agent_i        (ack_agent),
      .wr_ready_i         (wr_ready),
      .wr_done_i          (wr_done),
      .wr_done_entry_i    (wr_done_entry),
      .release_ready_i    (release_ready)
  );

  // Events seen, so that a quiet run cannot pass
  int unsigned named = 0;
  int unsigned unnamed = 0;
  int unsigned early_acks = 0;
  int unsigned releases = 0;
  int unsigned releases_at_bound = 0;
  int unsigned stray_answers = 0;
  int unsigned stray_done_acks = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.dat_take) named++;
      if (u_harness.rsp_take) named++;
      if (u_harness.snp_take) named++;
      if (dat_send && !u_harness.dat_name_valid) unnamed++;
      if (snp_send && !u_harness.snp_name_valid) unnamed++;
      if (u_harness.owed_ack && !u_harness.handed_q[ack_entry]) early_acks++;
      if (ack_valid && ack_op != RIN_DONE_ACK) stray_answers++;
      if (ack_valid && ack_op == RIN_DONE_ACK && !u_harness.owed_ack && u_harness.named_q[ack_entry]) begin
        stray_done_acks++;
      end
      if (u_harness.release_valid && release_ready) releases++;
      if (u_harness.early_ack_released) releases_at_bound++;
    end
  end

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Stimulus is set on the falling edge from the port model's state
  int unsigned busy_pct = 50;
  int unsigned done_wait[E];

  task automatic drive(int cycle);
    int candidates[$];

    // Messages start on their links
    dat_send = chance(busy_pct);
    dat_tracker = tracker_t'($urandom_range(NUM_TRACKERS - 1));
    dat_line = chance(50);
    dat_agent = agent_t'($urandom_range(NUM_AGENTS - 1));
    rsp_send = chance(busy_pct / 4);
    rsp_tracker = tracker_t'($urandom_range(NUM_TRACKERS - 1));
    rsp_line = chance(50);
    rsp_agent = agent_t'($urandom_range(NUM_AGENTS - 1));
    snp_send = chance(busy_pct / 2);
    snp_tracker = tracker_t'($urandom_range(NUM_TRACKERS - 1));
    snp_line = chance(50);
    snp_agent = agent_t'($urandom_range(NUM_AGENTS - 1));

    // Hand-offs and done-acks of named entries, in either order, and done-acks
    // from agents that owe none
    handoff_valid = 1'b0;
    candidates.delete();
    for (int e = 0; e < E; e++) begin
      if (u_harness.named_q[e] && !u_harness.handed_q[e]) candidates.push_back(e);
    end
    if (candidates.size() != 0 && chance(30)) begin
      handoff_valid = 1'b1;
      handoff_entry = done_ack_t'(candidates[$urandom_range(candidates.size() - 1)]);
      handoff_way_valid = chance(80);
    end

    ack_valid = 1'b0;
    candidates.delete();
    for (int e = 0; e < E; e++) begin
      if (u_harness.named_q[e] && !u_harness.acked_q[e]) candidates.push_back(e);
    end
    if (candidates.size() != 0 && chance(30)) begin
      ack_valid = 1'b1;
      ack_op = RIN_DONE_ACK;
      ack_entry = done_ack_t'(candidates[$urandom_range(candidates.size() - 1)]);
      ack_agent = u_harness.agent_of[ack_entry];
      if (chance(10)) ack_agent = ack_agent + 1'b1;
    end else if (chance(3)) begin
      ack_valid = 1'b1;
      ack_op = chance(50) ? RIN_SNOOP_ACK : RIN_FWD_DONE;
      ack_entry = done_ack_t'($urandom_range(E - 1));
    end

    // The snoop filter and hazard unit refuse at most two cycles in a row, and a
    // write is done within three cycles
    wr_ready = u_harness.wr_refused_q >= 2 || chance(50);
    release_ready = u_harness.release_refused_q >= 2 || chance(50);
    wr_done = 1'b0;
    for (int e = 0; e < E; e++) begin
      if (u_harness.writing_q[e] && !wr_done && u_harness.write_age_q[e] >= u_harness.DONE_DELAY - 1) begin
        wr_done = 1'b1;
        wr_done_entry = done_ack_t'(e);
      end
    end
    for (int e = 0; e < E; e++) begin
      if (u_harness.writing_q[e] && !wr_done && chance(40)) begin
        wr_done = 1'b1;
        wr_done_entry = done_ack_t'(e);
      end
    end
  endtask

  task automatic quiet_inputs();
    dat_send = 1'b0;
    dat_tracker = '0;
    dat_line = 1'b0;
    dat_agent = '0;
    rsp_send = 1'b0;
    rsp_tracker = '0;
    rsp_line = 1'b0;
    rsp_agent = '0;
    snp_send = 1'b0;
    snp_tracker = '0;
    snp_line = 1'b0;
    snp_agent = '0;
    handoff_valid = 1'b0;
    handoff_entry = '0;
    handoff_way_valid = 1'b0;
    ack_valid = 1'b0;
    ack_entry = '0;
    ack_op = RIN_DONE_ACK;
    ack_agent = '0;
    wr_ready = 1'b0;
    wr_done = 1'b0;
    wr_done_entry = '0;
    release_ready = 1'b0;
  endtask

  task automatic lighten();
    busy_pct = 25;
  endtask

  task automatic report();
    $display("done-ack sim: %0d cycles, %0d named, %0d sent without a name, %0d early acks,",
             CYCLES, named, unnamed, early_acks);
    $display("done-ack sim: %0d releases (%0d at the bound), %0d stray answers, %0d stray done-acks",
             releases, releases_at_bound, stray_answers, stray_done_acks);
  endtask

  function automatic logic events_seen();
    return named != 0 && unnamed != 0 && early_acks != 0 && releases != 0 && stray_answers != 0 &&
        stray_done_acks != 0;
  endfunction

`include "sph_formal_sim_run.svh"

endmodule
