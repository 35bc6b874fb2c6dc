// Caching agent of the testbench, a thin shell around agent_core_c
module sph_tb_agent
  import sph_pkg::*;
  import sph_tb_agent_pkg::*;
#(
    parameter int unsigned AGENT_ID = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,

    output logic         req_valid_o,
    output req_flit_t    req_flit_o,
    input  logic         req_ready_i,
    output logic         rsp_valid_o,
    output rsp_in_flit_t rsp_flit_o,
    input  logic         rsp_ready_i,
    output logic         dat_valid_o,
    output dat_in_flit_t dat_flit_o,
    input  logic         dat_ready_i,

    output logic          fwd_valid_o,
    output dat_out_flit_t fwd_flit_o,
    input  logic          fwd_ready_i,

    input logic          snp_valid_i,
    input snp_flit_t     snp_flit_i,
    input logic          rsp_valid_i,
    input rsp_out_flit_t rsp_flit_i,
    input logic          dat_valid_i,
    input dat_out_flit_t dat_flit_i
);

  // The behaviour sits in a package class so that the simulator builds it once,
  // not once per agent number.
  agent_core_c core = new(AGENT_ID);

  int unsigned loads_done;
  int unsigned stores_done;
  int unsigned evicts_done;
  int unsigned retries_seen;
  int unsigned resends_seen;
  int unsigned snoops_seen;
  int unsigned atomics_done;
  int unsigned stash_accepts;
  int unsigned stash_declines;
  int unsigned stash_fills;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core.reset_state();
      req_valid_o <= 1'b0;
      rsp_valid_o <= 1'b0;
      dat_valid_o <= 1'b0;
      fwd_valid_o <= 1'b0;
      req_flit_o <= '0;
      rsp_flit_o <= '0;
      dat_flit_o <= '0;
      fwd_flit_o <= '0;
    end else begin
      core.partner_withholding = sph_tb_top.u_home_check.held_now;
      core.step(link_up_i, req_valid_o && req_ready_i, rsp_valid_o && rsp_ready_i,
                dat_valid_o && dat_ready_i, fwd_valid_o && fwd_ready_i, snp_valid_i, snp_flit_i,
                rsp_valid_i, rsp_flit_i, dat_valid_i, dat_flit_i);

      req_valid_o <= link_up_i && core.req_q.size() != 0;
      rsp_valid_o <= link_up_i && core.rsp_q.size() != 0;
      dat_valid_o <= link_up_i && core.dat_q.size() != 0;
      fwd_valid_o <= link_up_i && core.fwd_q.size() != 0;
      if (core.req_q.size() != 0) req_flit_o <= core.req_q[0];
      if (core.rsp_q.size() != 0) rsp_flit_o <= core.rsp_q[0];
      if (core.dat_q.size() != 0) dat_flit_o <= core.dat_q[0];
      if (core.fwd_q.size() != 0) fwd_flit_o <= core.fwd_q[0];
    end

    loads_done <= core.loads_done;
    stores_done <= core.stores_done;
    evicts_done <= core.evicts_done;
    retries_seen <= core.retries_seen;
    resends_seen <= core.resends_seen;
    snoops_seen <= core.snoops_seen;
    atomics_done <= core.atomics_done;
    stash_accepts <= core.stash_accepts;
    stash_declines <= core.stash_declines;
    stash_fills <= core.stash_fills;
  end

  // Test interface

  function automatic void configure(agent_knobs_t knobs);
    core.configure(knobs);
  endfunction

  task automatic run(operation_e kind, longint unsigned line, atomic_args_t args = '0);
    operation_t operation = core.post(kind, line, 1'b1, args);
    while (!core.take_done(operation.id)) @(posedge clk_i);
  endtask

  task automatic load(input longint unsigned line);
    run(OPERATION_LOAD, line);
  endtask

  task automatic store(input longint unsigned line);
    run(OPERATION_STORE, line);
  endtask

  task automatic evict(input longint unsigned line);
    run(OPERATION_EVICT, line);
  endtask

  // Returns the old operand value from the atomic-old line
  task automatic atomic(input longint unsigned line, input atomic_args_t args, output longint unsigned old);
    run(OPERATION_ATOMIC, line, args);
    old = core.last_atomic_old;
  endtask

  function automatic void start_atomic(input longint unsigned line, input atomic_args_t args);
    void'(core.post(OPERATION_ATOMIC, line, 1'b0, args));
  endfunction

  function automatic void start_load(input longint unsigned line);
    void'(core.post(OPERATION_LOAD, line, 1'b0));
  endfunction

  function automatic void start_store(input longint unsigned line);
    void'(core.post(OPERATION_STORE, line, 1'b0));
  endfunction

  function automatic void start_evict(input longint unsigned line);
    void'(core.post(OPERATION_EVICT, line, 1'b0));
  endfunction

  task automatic wait_idle();
    do @(posedge clk_i); while (!core.is_idle());
  endtask

  function automatic state_e state_of(input longint unsigned line);
    return core.state_of(line);
  endfunction

  function automatic longint version_of(input longint unsigned line);
    return core.version_of(line);
  endfunction

  function automatic void evict_all();
    core.evict_all();
  endfunction

endmodule
