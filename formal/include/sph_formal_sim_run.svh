// Run of a property testbench, included in its module: a busy phase, a reset
// in mid-traffic and a lighter phase, then the check that every event was
// seen. The testbench provides CYCLES, clk, rst_n and the tasks and functions
// called below.
initial begin
  int unsigned seed;
  if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
  quiet_inputs();
  repeat (3) @(negedge clk);
  rst_n = 1'b1;

  for (int cycle = 0; cycle < CYCLES; cycle++) begin
    @(negedge clk);
    if (cycle == CYCLES / 2) begin
      rst_n = 1'b0;
      quiet_inputs();
      @(negedge clk);
      rst_n = 1'b1;
      lighten();
    end
    drive(cycle);
  end

  @(negedge clk);
  quiet_inputs();
  report();
  if (!events_seen()) begin
    $fatal(1, "%m: some event never happened, so a property went unchecked");
  end
  $display("SIM PASSED");
  $finish;
end
