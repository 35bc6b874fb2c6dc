// Requesters as the ingress proofs see them: each agent's resend grants and
// refusals not yet used by a resend, the I/O bridge's waiting request, and the
// trackers in use
module sph_formal_requesters
  import sph_cfg_pkg::*;
  import sph_pkg::*;
#(
    parameter int unsigned OPEN_W = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic   grant_valid_i,
    input agent_t grant_agent_i,
    input logic   refusal_valid_i,
    input agent_t refusal_agent_i,
    input logic   resend_valid_i,
    input agent_t resend_agent_i,

    input logic                    alloc_valid_i,
    input tracker_t                alloc_tracker_i,
    input logic [NUM_TRACKERS-1:0] release_i,

    input logic io_valid_i,
    input logic io_ready_i,
    input logic io_write_i,

    output logic [NUM_AGENTS-1:0][OPEN_W-1:0] grants_o,
    output logic [NUM_AGENTS-1:0][OPEN_W-1:0] refusals_o,
    output logic [  NUM_TRACKERS-1:0]         busy_o,
    output logic                              io_waiting_o,
    output logic                              io_dropped_o
);

  typedef logic [OPEN_W-1:0] open_t;

  logic io_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grants_o <= '0;
      refusals_o <= '0;
      busy_o <= '0;
      io_waiting_o <= 1'b0;
    end else begin
      for (int a = 0; a < NUM_AGENTS; a++) begin
        logic resent;
        resent = resend_valid_i && resend_agent_i == agent_t'(a);
        grants_o[a] <= grants_o[a] + open_t'(grant_valid_i && grant_agent_i == agent_t'(a)) -
            open_t'(resent);
        refusals_o[a] <= refusals_o[a] +
            open_t'(refusal_valid_i && refusal_agent_i == agent_t'(a)) - open_t'(resent);
      end
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        if (alloc_valid_i && alloc_tracker_i == tracker_t'(t)) begin
          busy_o[t] <= 1'b1;
        end else if (release_i[t]) begin
          busy_o[t] <= 1'b0;
        end
      end
      io_waiting_o <= io_valid_i && !io_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    io_write_q <= io_write_i;
  end

  assign io_dropped_o = io_waiting_o && (!io_valid_i || io_write_i != io_write_q);

endmodule
