// Init sweep: one set of every bank a cycle after reset, then init done
module sph_sf_init
  import sph_sf_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    output logic      active_o,
    output bank_set_t set_o,
    output logic      done_o
);

  `include "sph_assert.svh"

  // Sweep state
  bank_set_t set_q;
  logic active_q;
  logic done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q <= '0;
      active_q <= 1'b1;
      done_q <= 1'b0;
    end else if (active_q) begin
      set_q <= set_q + 1'b1;
      if (set_q == '1) begin
        active_q <= 1'b0;
        done_q   <= 1'b1;
      end
    end
  end

  assign active_o = active_q;
  assign set_o = set_q;
  assign done_o = done_q;

  `SPH_ASSERT(done_excludes_active_a, !(active_q && done_q), clk_i, rst_ni)

endmodule
