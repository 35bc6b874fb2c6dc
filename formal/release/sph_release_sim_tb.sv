// Random legal traffic on the release-stage proof top, so the same properties
// run as concurrent assertions in the simulator
module sph_release_sim_tb;
  import sph_cfg_pkg::*;
  import sph_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned N = NUM_TRACKERS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [N-1:0] wr_req;
  logic [N-1:0] wr_write;
  logic [N-1:0] wr_handoff;
  logic table_wr_valid;
  logic wr_ready;
  logic [N-1:0] release_req;
  logic [N-1:0] absorb_hit;
  logic table_release_valid;

  always #5 clk = ~clk;

  sph_release_formal u_harness (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .wr_req_i             (wr_req),
      .wr_write_i           (wr_write),
      .wr_handoff_i         (wr_handoff),
      .table_wr_valid_i     (table_wr_valid),
      .wr_ready_i           (wr_ready),
      .release_req_i        (release_req),
      .absorb_hit_i         (absorb_hit),
      .table_release_valid_i(table_release_valid)
  );

  // Events seen, so that a quiet run cannot pass
  int unsigned longest_write = 0;
  int unsigned longest_release = 0;
  int unsigned held_withdrawals = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < N; t++) begin
        longest_write = (int'(u_harness.wr_age_q[t]) > longest_write) ?
            int'(u_harness.wr_age_q[t]) : longest_write;
        longest_release = (int'(u_harness.release_age_q[t]) > longest_release) ?
            int'(u_harness.release_age_q[t]) : longest_release;
      end
      if (u_harness.u_release.u_release_arb.locked_q &&
          (release_req & u_harness.u_release.u_release_arb.locked_grant_q) == '0) begin
        held_withdrawals++;
      end
    end
  end

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Requests stay up until taken, except that a tracker sometimes withdraws
  // its release, and the port refuses at most two cycles in a row
  int unsigned load_pct = 70;

  task automatic drive(int cycle);
    for (int t = 0; t < N; t++) begin
      if (!u_harness.wr_req_q[t]) begin
        wr_req[t] = chance(load_pct);
        wr_write[t] = chance(80);
        wr_handoff[t] = chance(50);
      end
      if (!u_harness.release_req_q[t]) release_req[t] = chance(load_pct);
      else if (chance(10)) release_req[t] = 1'b0;
      absorb_hit[t] = chance(5);
    end
    if (!u_harness.table_wr_waiting_q) table_wr_valid = chance(load_pct);
    if (!u_harness.table_release_waiting_q) table_release_valid = chance(load_pct);
    wr_ready = u_harness.port_refused_q >= 2 || chance(50);
  endtask

  task automatic quiet_inputs();
    wr_req = '0;
    wr_write = '0;
    wr_handoff = '0;
    table_wr_valid = 1'b0;
    wr_ready = 1'b0;
    release_req = '0;
    absorb_hit = '0;
    table_release_valid = 1'b0;
  endtask

  task automatic lighten();
    load_pct = 30;
  endtask

  task automatic report();
    $display("release sim: %0d cycles, longest write wait %0d of %0d, longest release wait %0d of %0d, %0d held releases withdrawn",
             CYCLES, longest_write, u_harness.WRITE_BOUND, longest_release,
             u_harness.RELEASE_BOUND, held_withdrawals);
  endtask

  function automatic logic events_seen();
    return longest_write == int'(u_harness.WRITE_BOUND) &&
        longest_release == int'(u_harness.RELEASE_BOUND) && held_withdrawals != 0;
  endfunction

`include "sph_formal_sim_run.svh"

endmodule
