// Register block testbench, run at two numbers of error sources
module tb_regs;

  localparam int unsigned MANY_SOURCES = 11;
  localparam int unsigned FEW_SOURCES = 6;

  bit many_done;
  bit few_done;
  int unsigned many_errors;
  int unsigned few_errors;

  tb_regs_bench #(
      .NUM_SOURCES(MANY_SOURCES)
  ) u_many_sources (
      .done_o  (many_done),
      .errors_o(many_errors)
  );

  tb_regs_bench #(
      .NUM_SOURCES(FEW_SOURCES)
  ) u_few_sources (
      .done_o  (few_done),
      .errors_o(few_errors)
  );

  initial begin
    wait (many_done && few_done);
    if (many_errors + few_errors != 0) begin
      $fatal(1, "%0d errors at %0d sources, %0d at %0d", many_errors, MANY_SOURCES, few_errors,
             FEW_SOURCES);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
