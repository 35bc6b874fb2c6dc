// Outbound response and data links. Control flits from ingress and upgraded
// completions share the response link in turn. Fill and atomic-old
// completions read their tracker's slot and go out as two data flits on
// consecutive cycles, started only with two credits in hand so that a packet
// never splits. Both links restart their credit count from zero at link-up.
module sph_rsp_router
  import sph_cfg_pkg::*;
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,

    // Retry, resend and drop-ack flits from ingress
    input  logic          ctl_valid_i,
    output logic          ctl_ready_o,
    input  rsp_out_flit_t ctl_i,

    // Completions from the trackers
    input  logic      comp_valid_i,
    output logic      comp_ready_o,
    input  comp_req_t comp_i,

    // Data buffer, fill read port
    output logic     fill_rd_valid_o,
    input  logic     fill_rd_ready_i,
    output tracker_t fill_rd_slot_o,
    input  logic     fill_data_valid_i,
    input  logic     fill_data_beat_i,
    input  data_t    fill_data_i,

    // Response link out
    output logic          rsp_out_valid_o,
    output rsp_out_flit_t rsp_out_flit_o,
    input  logic          rsp_out_credit_i,

    // Data link out
    output logic          dat_out_valid_o,
    output dat_out_flit_t dat_out_flit_o,
    input  logic          dat_out_credit_i
);

  `include "sph_assert.svh"

  localparam int unsigned COMP_DEPTH = 2;

  typedef logic [CREDIT_W-1:0] credit_t;

  localparam credit_t CREDIT_MAX = '1;
  localparam credit_t PACKET_CREDITS = credit_t'(BEATS_PER_LINE);

  // Completion queues, one per link
  logic comp_upgraded;
  logic upg_full;
  logic upg_empty;
  logic upg_pop;
  // verilator lint_off UNUSEDSIGNAL
  // Kind and state of an upgraded completion are not sent
  comp_req_t upg_head;
  // verilator lint_on UNUSEDSIGNAL
  logic dat_full;
  logic dat_empty;
  logic dat_pop;
  comp_req_t dat_head;

  // Response link
  credit_t rsp_credit_q;
  credit_t rsp_credit_d;
  logic rsp_send;
  logic rsp_pick_upg;
  logic rsp_prio_upg_q;
  logic rsp_valid_q;
  rsp_out_flit_t rsp_flit_q;

  // Data link
  credit_t dat_credit_q;
  credit_t dat_credit_d;
  logic dat_start;
  comp_req_t header_q;
  logic dat_valid_q;
  dat_out_flit_t dat_flit_q;

  // verilator lint_off UNUSEDSIGNAL
  // Queue occupancy is only needed as full and empty here
  logic [$clog2(COMP_DEPTH+1)-1:0] upg_count;
  logic [$clog2(COMP_DEPTH+1)-1:0] dat_count;
  // verilator lint_on UNUSEDSIGNAL

  // Completion split
  assign comp_ready_o  = link_up_i && !upg_full && !dat_full;
  assign comp_upgraded = (comp_i.kind == COMP_UPGRADED);

  sph_fifo #(
      .WIDTH($bits(comp_req_t)),
      .DEPTH(COMP_DEPTH)
  ) u_upg_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (comp_valid_i && comp_ready_o && comp_upgraded),
      .data_i (comp_i),
      .full_o (upg_full),
      .pop_i  (upg_pop),
      .data_o (upg_head),
      .empty_o(upg_empty),
      .count_o(upg_count)
  );

  sph_fifo #(
      .WIDTH($bits(comp_req_t)),
      .DEPTH(COMP_DEPTH)
  ) u_dat_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (comp_valid_i && comp_ready_o && !comp_upgraded),
      .data_i (comp_i),
      .full_o (dat_full),
      .pop_i  (dat_pop),
      .data_o (dat_head),
      .empty_o(dat_empty),
      .count_o(dat_count)
  );

  // Response link: control flits and upgraded completions take turns
  assign rsp_send = link_up_i && (rsp_credit_q != '0) && (ctl_valid_i || !upg_empty);
  assign rsp_pick_upg = !upg_empty && (!ctl_valid_i || rsp_prio_upg_q);
  assign ctl_ready_o = rsp_send && !rsp_pick_upg;
  assign upg_pop = rsp_send && rsp_pick_upg;

  always_comb begin
    rsp_credit_d = rsp_credit_q;
    if (rsp_send) begin
      rsp_credit_d = rsp_credit_d - 1'b1;
    end
    if (rsp_out_credit_i) begin
      rsp_credit_d = rsp_credit_d + 1'b1;
    end
    if (!link_up_i) begin
      rsp_credit_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_credit_q <= '0;
      rsp_prio_upg_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_flit_q <= '0;
    end else begin
      rsp_credit_q <= rsp_credit_d;
      rsp_valid_q  <= rsp_send;
      if (rsp_send) begin
        rsp_prio_upg_q <= !rsp_pick_upg;
        if (rsp_pick_upg) begin
          rsp_flit_q <= '{
              op: ROUT_UPGRADED,
              dst: upg_head.dst,
              txn: upg_head.txn,
              hid: hid_t'(upg_head.tracker),
              line: upg_head.line
          };
        end else begin
          rsp_flit_q <= ctl_i;
        end
      end
    end
  end

  assign rsp_out_valid_o = rsp_valid_q;
  assign rsp_out_flit_o = rsp_flit_q;

  // Data link: a packet starts with its slot read and both credits taken
  assign fill_rd_valid_o = link_up_i && !dat_empty && (dat_credit_q >= PACKET_CREDITS);
  assign fill_rd_slot_o = dat_head.tracker;
  assign dat_start = fill_rd_valid_o && fill_rd_ready_i;
  assign dat_pop = dat_start;

  always_comb begin
    dat_credit_d = dat_credit_q;
    if (dat_start) begin
      dat_credit_d = dat_credit_d - PACKET_CREDITS;
    end
    if (dat_out_credit_i) begin
      dat_credit_d = dat_credit_d + 1'b1;
    end
    if (!link_up_i) begin
      dat_credit_d = '0;
    end
  end

  // Beats come back one and two cycles after the start. The next header can
  // load in the cycle of the second beat, which still goes out with the old one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_credit_q <= '0;
      header_q <= '0;
      dat_valid_q <= 1'b0;
      dat_flit_q <= '0;
    end else begin
      dat_credit_q <= dat_credit_d;
      if (dat_start) begin
        header_q <= dat_head;
      end
      dat_valid_q <= fill_data_valid_i;
      if (fill_data_valid_i) begin
        dat_flit_q <= '{
            op: (header_q.kind == COMP_ATOMIC_OLD) ? DOUT_ATOMIC_OLD : DOUT_FILL,
            dst: header_q.dst,
            txn: header_q.txn,
            hid: hid_t'(header_q.tracker),
            state: header_q.state,
            line: header_q.line,
            beat: fill_data_beat_i,
            data: fill_data_i
        };
      end
    end
  end

  assign dat_out_valid_o = dat_valid_q;
  assign dat_out_flit_o  = dat_flit_q;

  // Assertions
  `SPH_ASSERT_STABLE(ctl_stable_a, ctl_valid_i, ctl_ready_o, ctl_i, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(comp_stable_a, comp_valid_i, comp_ready_o, comp_i, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(fill_rd_stable_a, fill_rd_valid_o, fill_rd_ready_i, fill_rd_slot_o, clk_i,
                     rst_ni)
  `SPH_ASSERT(rsp_credit_overflow_a,
              !(rsp_out_credit_i && !rsp_send && rsp_credit_q == CREDIT_MAX), clk_i, rst_ni)
  `SPH_ASSERT(dat_credit_overflow_a,
              !(dat_out_credit_i && !dat_start && dat_credit_q == CREDIT_MAX), clk_i, rst_ni)
  `SPH_ASSERT(no_credit_before_link_up_a, !link_up_i |-> !(rsp_out_credit_i || dat_out_credit_i),
              clk_i, rst_ni)
  `SPH_ASSERT(comp_kind_a,
              comp_valid_i |-> comp_i.kind inside {COMP_UPGRADED, COMP_FILL, COMP_ATOMIC_OLD},
              clk_i, rst_ni)
  `SPH_ASSERT(
      fill_data_follows_a,
      dat_start |=> (fill_data_valid_i && !fill_data_beat_i) ##1
                                      (fill_data_valid_i && fill_data_beat_i),
      clk_i, rst_ni)
  `SPH_ASSERT(
      dat_beats_back_to_back_a,
      (dat_out_valid_o && !dat_out_flit_o.beat) |=> (dat_out_valid_o && dat_out_flit_o.beat),
      clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(ctl_valid_known_a, ctl_valid_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(comp_valid_known_a, comp_valid_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(credit_known_a, {rsp_out_credit_i, dat_out_credit_i}, clk_i, rst_ni)

endmodule
