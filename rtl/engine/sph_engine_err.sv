// Protocol error records of the engine, one log source per cause. The done-ack
// table's record passes straight through. Each tracker registers its causes,
// and since one answer, one snoop-data packet, one absorb and one decision
// reach the trackers in a cycle, every cause has at most one tracker. We OR the
// trackers' bits per cause, pick that tracker's line by the one-hot bits and
// register the record on the way out, so no cause waits behind another.
module sph_engine_err
  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_engine_pkg::*;
#(
    localparam int unsigned N = NUM_TRACKERS
) (
    input logic clk_i,
    input logic rst_ni,

    // Lane agents, in the cycle of the cause
    input agent_t rsp_agent_i,
    input agent_t snoop_data_agent_i,
    input agent_t absorb_agent_i,

    // Trackers, one cycle after the cause
    input trk_err_t   cause_i[N],
    input line_addr_t line_i [N],
    input agent_t     agent_i[N],

    // Done-ack table
    input logic       table_err_valid_i,
    input err_event_t table_err_i,

    output logic       [ENGINE_ERR_SOURCES-1:0] err_valid_o,
    output err_event_t [ENGINE_ERR_SOURCES-1:0] err_o
);

  `include "sph_assert.svh"

  localparam int unsigned FIRST = ERR_SOURCE_ANSWER;
  localparam int unsigned LAST = ENGINE_ERR_SOURCES - 1;

  // Lane agents, aligned with the registered causes
  agent_t rsp_agent_q;
  agent_t snoop_data_agent_q;
  agent_t absorb_agent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_agent_q <= '0;
      snoop_data_agent_q <= '0;
      absorb_agent_q <= '0;
    end else begin
      rsp_agent_q <= rsp_agent_i;
      snoop_data_agent_q <= snoop_data_agent_i;
      absorb_agent_q <= absorb_agent_i;
    end
  end

  // Causes by source
  logic [LAST:FIRST][N-1:0] caused;
  logic [N-1:0] held;

  always_comb begin
    for (int t = 0; t < N; t++) begin
      caused[ERR_SOURCE_ANSWER][t] = cause_i[t].answer;
      caused[ERR_SOURCE_SNOOP_DATA][t] = cause_i[t].snoop_data;
      caused[ERR_SOURCE_ABSORB][t] = cause_i[t].absorb;
      caused[ERR_SOURCE_DECISION][t] = cause_i[t].decision;
      held[t] = cause_i[t].held;
    end
  end

  // Line of the tracker with the cause, zero when it held none. A decision
  // error names the requester.
  line_addr_t record_line    [LAST:FIRST];
  agent_t     record_agent   [LAST:FIRST];
  agent_t     decision_agent;

  always_comb begin
    decision_agent = '0;
    for (int t = 0; t < N; t++) begin
      decision_agent = decision_agent | (caused[ERR_SOURCE_DECISION][t] ? agent_i[t] : '0);
    end
    for (int s = FIRST; s <= LAST; s++) begin
      record_line[s] = '0;
      for (int t = 0; t < N; t++) begin
        record_line[s] = record_line[s] | ((caused[s][t] && held[t]) ? line_i[t] : '0);
      end
    end
  end

  assign record_agent[ERR_SOURCE_ANSWER] = rsp_agent_q;
  assign record_agent[ERR_SOURCE_SNOOP_DATA] = snoop_data_agent_q;
  assign record_agent[ERR_SOURCE_ABSORB] = absorb_agent_q;
  assign record_agent[ERR_SOURCE_DECISION] = decision_agent;

  // Records
  logic       [LAST:FIRST] valid_q;
  err_event_t [LAST:FIRST] record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      record_q <= '0;
    end else begin
      for (int s = FIRST; s <= LAST; s++) begin
        valid_q[s] <= caused[s] != '0;
        record_q[s] <= '{
            class_: ERR_PROTOCOL,
            set: line_index(record_line[s]),
            way: '0,
            line: record_line[s],
            agent: record_agent[s]
        };
      end
    end
  end

  assign err_valid_o[ERR_SOURCE_TABLE] = table_err_valid_i;
  assign err_o[ERR_SOURCE_TABLE] = table_err_i;
  assign err_valid_o[LAST:FIRST] = valid_q;
  assign err_o[LAST:FIRST] = record_q;

  // One tracker per cause, and evictions and decisions only reach a tracker
  // that holds a line
  `SPH_ASSERT_ONEHOT0(answer_one_a, caused[ERR_SOURCE_ANSWER], clk_i, rst_ni)
  `SPH_ASSERT_ONEHOT0(snoop_data_one_a, caused[ERR_SOURCE_SNOOP_DATA], clk_i, rst_ni)
  `SPH_ASSERT_ONEHOT0(absorb_one_a, caused[ERR_SOURCE_ABSORB], clk_i, rst_ni)
  `SPH_ASSERT_ONEHOT0(decision_one_a, caused[ERR_SOURCE_DECISION], clk_i, rst_ni)
  `SPH_ASSERT(absorb_held_a, (caused[ERR_SOURCE_ABSORB] & ~held) == '0, clk_i, rst_ni)
  `SPH_ASSERT(decision_held_a, (caused[ERR_SOURCE_DECISION] & ~held) == '0, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(err_valid_known_a, err_valid_o, clk_i, rst_ni)

endmodule
