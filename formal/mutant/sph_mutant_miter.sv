// Harness of a fault proof: reset in the first cycle, every other input free
module sph_mutant_miter (
    input logic clk_i,
    input logic rst_ni
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // The pair module is the miter of the original and the faulty copy, built
  // by the proof script. Its other inputs are left open and become free.
  sph_mutant_pair u_pair (
      .in_clk_i (clk_i),
      .in_rst_ni(rst_ni)
  );

endmodule
