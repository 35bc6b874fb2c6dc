// Shared parts of the proof tops
`ifndef SPH_FORMAL_SVH
`define SPH_FORMAL_SVH

// One reset at the start of a proof, and the rest of the run out of reset
`ifdef FORMAL
`define SPH_FORMAL_RESET_ONCE(clk, rst_n) \
  logic reset_done_q = 1'b0; \
  always_ff @(posedge clk) reset_done_q <= 1'b1; \
  always_comb assume (rst_n == reset_done_q);
`else
`define SPH_FORMAL_RESET_ONCE(clk, rst_n)
`endif

`endif
