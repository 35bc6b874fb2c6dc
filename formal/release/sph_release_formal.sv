// Proof top for the release stage: no tracker and no done-ack entry waits
// longer than a fixed bound for the snoop filter write port or the release port,
// and a release goes out only for a request that was up when it was taken
module sph_release_formal
  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_TRACKERS-1:0] wr_req_i,
    input logic [NUM_TRACKERS-1:0] wr_write_i,
    input logic [NUM_TRACKERS-1:0] wr_handoff_i,
    input logic                    table_wr_valid_i,
    input logic                    wr_ready_i,
    input logic [NUM_TRACKERS-1:0] release_req_i,
    input logic [NUM_TRACKERS-1:0] absorb_hit_i,
    input logic                    table_release_valid_i
);

  `include "sph_assert.svh"
  `include "sph_formal.svh"

  localparam int unsigned N = NUM_TRACKERS;

  // The snoop filter refuses a write for at most READY_GAP cycles in a row
  localparam int unsigned READY_GAP = 2;

  // A waiting write is taken once the writes ahead of it have gone: the
  // done-ack table and the trackers take turns, so at most 2N - 1 are ahead,
  // each held up to READY_GAP + 1 cycles, plus the two stages of the write
  // pipeline. A waiting release has at most 2N - 1 releases ahead of it. A
  // tracker may withdraw its release while the port holds its grant, which
  // leaves the trackers' turn of that cycle unused, so cycles in which a
  // tracker withdraws do not count against the others.
  localparam int unsigned WRITE_BOUND = (2 * N - 1) * (READY_GAP + 1) + 2;
  localparam int unsigned RELEASE_BOUND = 2 * N - 1;

  localparam int unsigned AGE_W = 4;

  typedef logic [AGE_W-1:0] age_t;

  `SPH_FORMAL_RESET_ONCE(clk_i, rst_ni)

  done_ack_t  entry_of[N];
  line_addr_t line_of[N];
  way_t       way_of[N];
  dir_live_t  live_of[N];

  always_comb begin
    for (int t = 0; t < N; t++) begin
      entry_of[t] = '0;
      line_of[t] = '0;
      way_of[t] = '0;
      live_of[t] = '0;
    end
  end

  logic [N-1:0] wr_accept;
  logic table_wr_ready;
  logic wr_valid;
  logic [N-1:0] release_accept;
  logic table_release_ready;
  logic release_valid;
  hid_t release_hid;

  /* verilator lint_off PINCONNECTEMPTY */
  sph_engine_release u_release (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .wr_req_i             (wr_req_i),
      .wr_accept_o          (wr_accept),
      .wr_write_i           (wr_write_i),
      .wr_handoff_i         (wr_handoff_i),
      .entry_i              (entry_of),
      .line_i               (line_of),
      .way_i                (way_of),
      .live_i               (live_of),
      .table_wr_valid_i     (table_wr_valid_i),
      .table_wr_ready_o     (table_wr_ready),
      .table_wr_entry_i     ('0),
      .table_wr_line_i      ('0),
      .table_wr_way_i       ('0),
      .wr_valid_o           (wr_valid),
      .wr_ready_i           (wr_ready_i),
      .wr_o                 (),
      .release_req_i        (release_req_i),
      .release_accept_o     (release_accept),
      .absorb_hit_i         (absorb_hit_i),
      .table_release_valid_i(table_release_valid_i),
      .table_release_ready_o(table_release_ready),
      .release_valid_o      (release_valid),
      .release_hid_o        (release_hid)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Cycles each request has waited, and the port's refusals in a row
  age_t wr_age_q[N];
  age_t release_age_q[N];
  age_t table_wr_age_q;
  age_t table_release_age_q;
  logic [1:0] port_refused_q;
  logic [N-1:0] wr_req_q;
  logic [N-1:0] release_req_q;
  logic table_wr_waiting_q;
  logic table_release_waiting_q;
  logic [N-1:0] release_asked_q;
  logic table_release_asked_q;
  logic release_withdrawn;

  assign release_withdrawn = (release_req_q & ~release_req_i) != '0;

  function automatic age_t older(logic waiting, age_t age);
    return (waiting && age != '1) ? age + 1'b1 : '0;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_age_q <= '{default: '0};
      release_age_q <= '{default: '0};
      table_wr_age_q <= '0;
      table_release_age_q <= '0;
      port_refused_q <= '0;
      wr_req_q <= '0;
      release_req_q <= '0;
      table_wr_waiting_q <= 1'b0;
      table_release_waiting_q <= 1'b0;
      release_asked_q <= '0;
      table_release_asked_q <= 1'b0;
    end else begin
      for (int t = 0; t < N; t++) begin
        wr_age_q[t] <= older(wr_req_i[t] && !wr_accept[t], wr_age_q[t]);
        if (release_withdrawn && release_req_i[t] && !release_accept[t]) begin
          release_age_q[t] <= release_age_q[t];
        end else begin
          release_age_q[t] <= older(release_req_i[t] && !release_accept[t], release_age_q[t]);
        end
      end
      table_wr_age_q <= older(table_wr_valid_i && !table_wr_ready, table_wr_age_q);
      table_release_age_q <= older(table_release_valid_i && !table_release_ready,
                                   table_release_age_q);
      port_refused_q <= (wr_valid && !wr_ready_i) ? port_refused_q + 1'b1 : '0;
      wr_req_q <= wr_req_i & ~wr_accept;
      release_req_q <= release_req_i & ~release_accept;
      table_wr_waiting_q <= table_wr_valid_i && !table_wr_ready;
      table_release_waiting_q <= table_release_valid_i && !table_release_ready;
      release_asked_q <= release_req_i & ~absorb_hit_i;
      table_release_asked_q <= table_release_valid_i;
    end
  end

  // Properties
  logic write_late;
  logic release_late;
  logic release_unasked;

  // The release of a tracker follows a cycle in which it asked and absorbed
  // no eviction, and a done-ack entry's follows the table's request
  assign release_unasked = release_valid &&
      (hid_is_tracker(release_hid) ? !release_asked_q[tracker_t'(release_hid)] :
                                     !table_release_asked_q);

  always_comb begin
    write_late = table_wr_age_q > age_t'(WRITE_BOUND);
    release_late = table_release_age_q > age_t'(RELEASE_BOUND);
    for (int t = 0; t < N; t++) begin
      write_late = write_late || wr_age_q[t] > age_t'(WRITE_BOUND);
      release_late = release_late || release_age_q[t] > age_t'(RELEASE_BOUND);
    end
  end

  `SPH_ASSERT(write_bound_a, !write_late, clk_i, rst_ni)
  `SPH_ASSERT(release_bound_a, !release_late, clk_i, rst_ni)
  `SPH_ASSERT(release_asked_a, !release_unasked, clk_i, rst_ni)

  // Environment rules: write requests and the table's releases wait until
  // taken, a tracker's release may be withdrawn at any time, and the port
  // refuses for at most READY_GAP cycles in a row
  logic request_dropped;
  logic port_slow;

  assign request_dropped = (wr_req_q & ~wr_req_i) != '0 ||
      (table_wr_waiting_q && !table_wr_valid_i) ||
      (table_release_waiting_q && !table_release_valid_i);
  assign port_slow = wr_valid && !wr_ready_i && port_refused_q >= 2'(READY_GAP);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (!request_dropped);
      assume (!port_slow);
      assert (!write_late);
      assert (!release_late);
      assert (!release_unasked);
    end
  end
`endif

endmodule
