// Proof top for the done-ack table: one name per message, one release per
// hand-off, and no release before the hand-off and the owing agent's done-ack
module sph_done_ack_formal
  import sph_cfg_pkg::*;
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Messages that start on the data, response and snoop links
    input logic     dat_send_i,
    input tracker_t dat_tracker_i,
    input logic     dat_line_i,
    input agent_t   dat_agent_i,
    input logic     rsp_send_i,
    input tracker_t rsp_tracker_i,
    input logic     rsp_line_i,
    input agent_t   rsp_agent_i,
    input logic     snp_send_i,
    input tracker_t snp_tracker_i,
    input logic     snp_line_i,
    input agent_t   snp_agent_i,

    input logic      handoff_valid_i,
    input done_ack_t handoff_entry_i,
    input logic      handoff_way_valid_i,
    input logic      ack_valid_i,
    input done_ack_t ack_entry_i,
    input rin_op_e   ack_op_i,
    input agent_t    ack_agent_i,

    input logic      wr_ready_i,
    input logic      wr_done_i,
    input done_ack_t wr_done_entry_i,
    input logic      release_ready_i
);

  `include "sph_assert.svh"
  `include "sph_formal.svh"

  localparam int unsigned E = NUM_DONE_ACKS;

  // Environment latencies: the snoop filter and the hazard unit refuse for at
  // most READY_GAP cycles in a row, and a give-back write is done at most
  // DONE_DELAY cycles after it was accepted
  localparam int unsigned READY_GAP = 2;
  localparam int unsigned DONE_DELAY = 3;

  // An entry with both its hand-off and its done-ack releases its line within
  // this many cycles: a turn behind every other entry at each of the two
  // ports, its own turn, the write, and one cycle to register
  localparam int unsigned RELEASE_BOUND = (2 * E - 1) * (READY_GAP + 1) + DONE_DELAY + 1;

  localparam int unsigned AGE_W = $clog2(RELEASE_BOUND + 2);

  typedef logic [AGE_W-1:0] age_t;

  `SPH_FORMAL_RESET_ONCE(clk_i, rst_ni)

  function automatic line_addr_t pick_line(logic sel);
    line_addr_t line;
    line = '0;
    line[SLICE_BITS] = sel;
    return line;
  endfunction

  logic dat_name_valid;
  done_ack_t dat_name;
  logic rsp_name_valid;
  done_ack_t rsp_name;
  logic snp_name_valid;
  done_ack_t snp_name;
  logic dat_take;
  logic rsp_take;
  logic snp_take;
  logic wr_valid;
  done_ack_t wr_entry;
  line_addr_t wr_line;
  way_t wr_way;
  logic release_valid;
  done_ack_t release_entry;

  // Port model of every entry: named by a message, handed off, acked by the
  // agent that owes the done-ack, its way written back, and the line, tracker
  // and owing agent of the message that named it
  logic named_q[E];
  logic handed_q[E];
  logic acked_q[E];
  logic has_way_q[E];
  logic writing_q[E];
  logic written_q[E];
  logic line_of[E];
  tracker_t tracker_of[E];
  agent_t agent_of[E];
  age_t age_q[E];
  age_t write_age_q[E];
  logic [1:0] wr_refused_q;
  logic [1:0] release_refused_q;

  // A message takes its link's offer as it starts, if there is one
  assign dat_take = dat_send_i && dat_name_valid;
  assign rsp_take = rsp_send_i && rsp_name_valid;
  assign snp_take = snp_send_i && snp_name_valid;

  /* verilator lint_off PINCONNECTEMPTY */
  // Home ids past the last entry reach the table as unused, as the tracker
  // array marks them, and name no entry of the model
  logic ack_past_table;

  assign ack_past_table = int'(ack_entry_i) >= E;

  sph_done_ack u_done_ack (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .dat_name_valid_o   (dat_name_valid),
      .dat_name_o         (dat_name),
      .dat_bind_i         (dat_take),
      .dat_tracker_i      (dat_tracker_i),
      .dat_line_i         (pick_line(dat_line_i)),
      .dat_agent_i        (dat_agent_i),
      .rsp_name_valid_o   (rsp_name_valid),
      .rsp_name_o         (rsp_name),
      .rsp_bind_i         (rsp_take),
      .rsp_tracker_i      (rsp_tracker_i),
      .rsp_line_i         (pick_line(rsp_line_i)),
      .rsp_agent_i        (rsp_agent_i),
      .snp_name_valid_o   (snp_name_valid),
      .snp_name_o         (snp_name),
      .snp_bind_i         (snp_take),
      .snp_tracker_i      (snp_tracker_i),
      .snp_line_i         (pick_line(snp_line_i)),
      .snp_agent_i        (snp_agent_i),
      .handoff_valid_i    (handoff_valid_i),
      .handoff_entry_i    (handoff_entry_i),
      .handoff_tracker_i  (tracker_of[handoff_entry_i]),
      .handoff_way_valid_i(handoff_way_valid_i),
      .handoff_way_i      (way_t'(line_of[handoff_entry_i])),
      .ack_valid_i        (ack_valid_i),
      .ack_unused_i       (ack_past_table),
      .ack_entry_i        (ack_entry_i),
      .ack_op_i           (ack_op_i),
      .ack_agent_i        (ack_agent_i),
      .wr_valid_o         (wr_valid),
      .wr_ready_i         (wr_ready_i),
      .wr_entry_o         (wr_entry),
      .wr_line_o          (wr_line),
      .wr_way_o           (wr_way),
      .wr_done_i          (wr_done_i),
      .wr_done_entry_i    (wr_done_entry_i),
      .release_valid_o    (release_valid),
      .release_ready_i    (release_ready_i),
      .release_entry_o    (release_entry),
      .err_valid_o        (),
      .err_o              (),
      .busy_o             (),
      .line_o             ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A done-ack from any other agent, or to an entry that no message named, is
  // stray and must change nothing
  logic owed_ack;

  assign owed_ack = ack_valid_i && !ack_past_table && ack_op_i == RIN_DONE_ACK &&
      named_q[ack_entry_i] && ack_agent_i == agent_of[ack_entry_i];

  logic released[E];
  logic written[E];
  logic write_done[E];
  logic taken[E];

  always_comb begin
    for (int e = 0; e < E; e++) begin
      taken[e] = (dat_take && dat_name == done_ack_t'(e)) || (rsp_take && rsp_name == done_ack_t'(e)) ||
          (snp_take && snp_name == done_ack_t'(e));
      released[e] = release_valid && release_ready_i && release_entry == done_ack_t'(e);
      written[e] = wr_valid && wr_ready_i && wr_entry == done_ack_t'(e);
      write_done[e] = wr_done_i && wr_done_entry_i == done_ack_t'(e);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < E; e++) begin
        named_q[e] <= 1'b0;
        handed_q[e] <= 1'b0;
        acked_q[e] <= 1'b0;
        has_way_q[e] <= 1'b0;
        writing_q[e] <= 1'b0;
        written_q[e] <= 1'b0;
        age_q[e] <= '0;
        write_age_q[e] <= '0;
      end
      wr_refused_q <= '0;
      release_refused_q <= '0;
    end else begin
      for (int e = 0; e < E; e++) begin
        if (released[e]) begin
          named_q[e] <= 1'b0;
          handed_q[e] <= 1'b0;
          acked_q[e] <= 1'b0;
          written_q[e] <= 1'b0;
        end
        if (taken[e]) begin
          named_q[e] <= 1'b1;
        end
        if (handoff_valid_i && handoff_entry_i == done_ack_t'(e)) begin
          handed_q[e] <= 1'b1;
          has_way_q[e] <= handoff_way_valid_i;
        end
        if (owed_ack && ack_entry_i == done_ack_t'(e)) begin
          acked_q[e] <= 1'b1;
        end
        if (written[e]) begin
          writing_q[e] <= 1'b1;
        end
        if (write_done[e]) begin
          writing_q[e] <= 1'b0;
          written_q[e] <= 1'b1;
        end
        age_q[e] <= (handed_q[e] && acked_q[e] && !released[e] && age_q[e] != '1) ?
            age_q[e] + 1'b1 : '0;
        write_age_q[e] <= (writing_q[e] && !write_done[e] && write_age_q[e] != '1) ?
            write_age_q[e] + 1'b1 : '0;
      end
      wr_refused_q <= (wr_valid && !wr_ready_i) ? wr_refused_q + 1'b1 : '0;
      release_refused_q <= (release_valid && !release_ready_i) ? release_refused_q + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < E; e++) begin
      if (dat_take && dat_name == done_ack_t'(e)) begin
        line_of[e] <= dat_line_i;
        tracker_of[e] <= dat_tracker_i;
        agent_of[e] <= dat_agent_i;
      end
      if (rsp_take && rsp_name == done_ack_t'(e)) begin
        line_of[e] <= rsp_line_i;
        tracker_of[e] <= rsp_tracker_i;
        agent_of[e] <= rsp_agent_i;
      end
      if (snp_take && snp_name == done_ack_t'(e)) begin
        line_of[e] <= snp_line_i;
        tracker_of[e] <= snp_tracker_i;
        agent_of[e] <= snp_agent_i;
      end
    end
  end

  // Properties
  logic named_twice;
  logic release_unowed;
  logic release_early;
  logic write_early;
  logic write_wrong_line;
  logic release_late;

  always_comb begin
    named_twice = (dat_take && rsp_take && dat_name == rsp_name) ||
        (dat_take && snp_take && dat_name == snp_name) ||
        (rsp_take && snp_take && rsp_name == snp_name);
    release_unowed = 1'b0;
    release_early = 1'b0;
    write_early = 1'b0;
    release_late = 1'b0;
    for (int e = 0; e < E; e++) begin
      if (taken[e]) begin
        named_twice = named_twice || named_q[e];
      end
      if (released[e]) begin
        release_unowed = release_unowed || !named_q[e] || !handed_q[e];
        release_early = release_early || !acked_q[e] || (has_way_q[e] && !written_q[e]);
      end
      if (written[e]) begin
        write_early = write_early || !named_q[e] || !handed_q[e] || !acked_q[e] || !has_way_q[e] ||
            writing_q[e] || written_q[e];
      end
      if (age_q[e] > age_t'(RELEASE_BOUND)) begin
        release_late = 1'b1;
      end
    end
    write_wrong_line = wr_valid && (wr_line != pick_line(line_of[wr_entry]) ||
                                    wr_way != way_t'(line_of[wr_entry]));
  end

  `SPH_ASSERT(named_once_a, !named_twice, clk_i, rst_ni)
  `SPH_ASSERT(release_once_per_handoff_a, !release_unowed, clk_i, rst_ni)
  `SPH_ASSERT(release_after_ack_a, !release_early, clk_i, rst_ni)
  `SPH_ASSERT(write_after_ack_a, !write_early, clk_i, rst_ni)
  `SPH_ASSERT(write_named_line_a, !write_wrong_line, clk_i, rst_ni)
  `SPH_ASSERT(release_bound_a, !release_late, clk_i, rst_ni)

  // Events that the properties need, so that neither run passes vacuously
  logic early_ack_released;
  logic both_named;

  always_comb begin
    early_ack_released = 1'b0;
    for (int e = 0; e < E; e++) begin
      if (released[e] && age_q[e] == age_t'(RELEASE_BOUND)) begin
        early_ack_released = 1'b1;
      end
    end
  end

  assign both_named = dat_take && snp_take;

  `SPH_COVER(release_at_bound_c, early_ack_released, clk_i, rst_ni)
  `SPH_COVER(both_named_c, both_named, clk_i, rst_ni)

  // Environment rules
  logic handoff_illegal;
  logic ack_illegal;
  logic done_illegal;
  logic ports_slow;

  always_comb begin
    handoff_illegal = handoff_valid_i && (!named_q[handoff_entry_i] || handed_q[handoff_entry_i]);
    ack_illegal = owed_ack && acked_q[ack_entry_i];
    done_illegal = wr_done_i && !writing_q[wr_done_entry_i];
    ports_slow = (wr_valid && !wr_ready_i && wr_refused_q >= 2'(READY_GAP)) ||
        (release_valid && !release_ready_i && release_refused_q >= 2'(READY_GAP));
    for (int e = 0; e < E; e++) begin
      if (writing_q[e] && !write_done[e] && write_age_q[e] >= age_t'(DONE_DELAY - 1)) begin
        ports_slow = 1'b1;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (!handoff_illegal);
      assume (!ack_illegal);
      assume (!done_illegal);
      assume (!ports_slow);
      assert (!named_twice);
      assert (!release_unowed);
      assert (!release_early);
      assert (!write_early);
      assert (!write_wrong_line);
      assert (!release_late);
      cover (early_ack_released);
      cover (both_named);
    end
  end
`endif

endmodule
