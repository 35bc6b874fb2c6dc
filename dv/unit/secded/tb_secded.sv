// SECDED encoder and decoder: every single error and sampled double errors
module tb_secded;

  localparam int unsigned TAG_LARGE_W = 28;
  localparam int unsigned TAG_SMALL_W = 29;
  localparam int unsigned DIR_W = 32;
  localparam int unsigned DOUBLE_SAMPLES = 4000;

  logic clk;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Watchdog
  initial begin
    repeat (2_000_000) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  logic done_large;
  logic done_small;
  logic done_dir;
  int   errors_large;
  int   errors_small;
  int   errors_dir;

  tb_secded_width #(
      .DATA_W(TAG_LARGE_W),
      .DOUBLE_SAMPLES(DOUBLE_SAMPLES),
      .SEED(11)
  ) u_tag_large (
      .clk_i   (clk),
      .done_o  (done_large),
      .errors_o(errors_large)
  );

  tb_secded_width #(
      .DATA_W(TAG_SMALL_W),
      .DOUBLE_SAMPLES(DOUBLE_SAMPLES),
      .SEED(23)
  ) u_tag_small (
      .clk_i   (clk),
      .done_o  (done_small),
      .errors_o(errors_small)
  );

  tb_secded_width #(
      .DATA_W(DIR_W),
      .DOUBLE_SAMPLES(DOUBLE_SAMPLES),
      .SEED(37)
  ) u_dir (
      .clk_i   (clk),
      .done_o  (done_dir),
      .errors_o(errors_dir)
  );

  initial begin
    wait (done_large && done_small && done_dir);
    errors = errors_large + errors_small + errors_dir;
    if (errors != 0) begin
      $fatal(1, "%0d SECDED checks failed", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
