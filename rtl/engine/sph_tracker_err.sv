// A tracker's protocol error record, held until the engine takes it
module sph_tracker_err
  import sph_cfg_pkg::*;
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Causes
    input logic   rsp_error_i,
    input agent_t rsp_agent_i,
    input logic   data_error_i,
    input agent_t data_agent_i,
    input logic   absorb_error_i,
    input agent_t absorb_agent_i,
    input logic   decide_error_i,

    // The request's line is only reported while the tracker holds it
    input logic       busy_i,
    input line_addr_t line_i,
    input agent_t     agent_i,

    output logic       req_o,
    output err_event_t err_o,
    input  logic       accept_i
);

  `include "sph_assert.svh"

  // Causes are registered and the record is built a cycle later. The record
  // keeps its own copy of the line, because the tracker can free and take a
  // new request while the record waits for the engine. The copy is made a
  // cycle after the cause, when the line is still the cause's, since only a
  // free tracker takes a request and a free tracker's records give line zero.
  logic err_rsp_q, err_data_q, err_absorb_q, err_decide_q;
  agent_t err_rsp_agent_q, err_data_agent_q, err_absorb_agent_q;
  logic err_known_q;
  logic err_pending_q, err_pending_d;
  agent_t err_agent_q, err_agent_d;
  line_addr_t err_line_q, err_line_d;

  always_comb begin
    err_pending_d = err_pending_q && !accept_i;
    err_agent_d = err_agent_q;
    err_line_d = err_line_q;
    if ((err_rsp_q || err_data_q || err_absorb_q || err_decide_q) && !err_pending_q) begin
      err_pending_d = 1'b1;
      err_line_d = err_known_q ? line_i : '0;
      err_agent_d = err_rsp_q ? err_rsp_agent_q :
                    err_data_q ? err_data_agent_q :
                    err_absorb_q ? err_absorb_agent_q : agent_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_rsp_q <= 1'b0;
      err_data_q <= 1'b0;
      err_absorb_q <= 1'b0;
      err_decide_q <= 1'b0;
      err_rsp_agent_q <= '0;
      err_data_agent_q <= '0;
      err_absorb_agent_q <= '0;
      err_known_q <= 1'b0;
      err_pending_q <= 1'b0;
      err_agent_q <= '0;
      err_line_q <= '0;
    end else begin
      err_rsp_q <= rsp_error_i;
      err_data_q <= data_error_i;
      err_absorb_q <= absorb_error_i;
      err_decide_q <= decide_error_i;
      err_rsp_agent_q <= rsp_agent_i;
      err_data_agent_q <= data_agent_i;
      err_absorb_agent_q <= absorb_agent_i;
      err_known_q <= busy_i;
      err_pending_q <= err_pending_d;
      err_agent_q <= err_agent_d;
      err_line_q <= err_line_d;
    end
  end

  assign req_o = err_pending_q;
  assign err_o = '{
          class_: ERR_PROTOCOL,
          set: line_index(err_line_q),
          way: '0,
          line: err_line_q,
          agent: err_agent_q
      };

  `SPH_ASSERT(accept_when_pending_a, accept_i |-> err_pending_q, clk_i, rst_ni)

endmodule
