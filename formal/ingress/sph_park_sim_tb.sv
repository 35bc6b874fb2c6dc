// Random pushes and pops on the park proof top, so the same properties run as
// concurrent assertions in the simulator
module sph_park_sim_tb;
  import sph_cfg_pkg::*;
  import sph_pkg::*;

  localparam int unsigned CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic push;
  logic pop;

  always #5 clk = ~clk;

  sph_park_formal u_harness (
      .clk_i (clk),
      .rst_ni(rst_n),
      .push_i(push),
      .pop_i (pop)
  );

  // Events seen, so that a quiet run cannot pass
  int unsigned pops = 0;
  int unsigned full = 0;
  int unsigned same_cycle = 0;
  int unsigned pass_through = 0;
  int unsigned push_pct = 50;

  always @(posedge clk) begin
    if (rst_n) begin
      if (pop) pops++;
      if (int'(u_harness.used) == u_harness.ENTRIES) full++;
      if (push && pop) same_cycle++;
      if (push && u_harness.u_park.tail_q == u_harness.u_park.head_d) pass_through++;
    end
  end

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic drive(int cycle);
    push = chance(push_pct) && int'(u_harness.used) < u_harness.ENTRIES;
    pop = chance(50) && u_harness.used != '0;
  endtask

  task automatic quiet_inputs();
    push = 1'b0;
    pop  = 1'b0;
  endtask

  task automatic lighten();
    push_pct = 30;
  endtask

  task automatic report();
    $display("park sim: %0d cycles, %0d heads taken, %0d cycles full, %0d push and pop together,",
             CYCLES, pops, full, same_cycle);
    $display("park sim: %0d writes into the row read ahead", pass_through);
  endtask

  function automatic logic events_seen();
    return pops != 0 && full != 0 && same_cycle != 0 && pass_through != 0;
  endfunction

`include "sph_formal_sim_run.svh"

endmodule
