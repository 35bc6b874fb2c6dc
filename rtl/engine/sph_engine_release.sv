// Snoop filter writes and line releases of the trackers and the done-ack table.
// The winning tracker's live state is registered first and encoded in the next
// stage, because the encoder is too deep to follow the arbiter and its 64-way
// mux in one cycle. Trackers and done-ack entries take turns on both ports.
module sph_engine_release
  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Tracker writes
    input  logic       [NUM_TRACKERS-1:0] wr_req_i,
    output logic       [NUM_TRACKERS-1:0] wr_accept_o,
    input  logic       [NUM_TRACKERS-1:0] wr_write_i,
    input  logic       [NUM_TRACKERS-1:0] wr_handoff_i,
    input  done_ack_t                     entry_i     [NUM_TRACKERS],
    input  line_addr_t                    line_i      [NUM_TRACKERS],
    input  way_t                          way_i       [NUM_TRACKERS],
    input  dir_live_t                     live_i      [NUM_TRACKERS],

    // Done-ack give-backs
    input  logic       table_wr_valid_i,
    output logic       table_wr_ready_o,
    input  done_ack_t  table_wr_entry_i,
    input  line_addr_t table_wr_line_i,
    input  way_t       table_wr_way_i,

    output logic      wr_valid_o,
    input  logic      wr_ready_i,
    output sf_write_t wr_o,

    // Releases. One granted in the cycle in which its tracker absorbs an
    // eviction is dropped, because the tracker must write the edited entry first.
    input  logic      [NUM_TRACKERS-1:0] release_req_i,
    output logic      [NUM_TRACKERS-1:0] release_accept_o,
    input  logic      [NUM_TRACKERS-1:0] absorb_hit_i,
    input  logic                         table_release_valid_i,
    output logic                         table_release_ready_o,
    input  done_ack_t                    table_release_entry_i,

    output logic release_valid_o,
    output hid_t release_hid_o
);

  `include "sph_assert.svh"

  localparam int unsigned N = NUM_TRACKERS;

  typedef struct packed {
    hid_t       hid;
    logic       write;
    logic       handoff;
    hid_t       next_hid;
    line_addr_t line;
    way_t       way;
    dir_live_t  live;
  } write_stage_t;

  function automatic hid_t done_ack_hid(done_ack_t index);
    return hid_t'(DONE_ACK_HID_BASE + int'(index));
  endfunction

  logic                 wr_grant_valid;
  tracker_t             wr_index;
  logic         [N-1:0] wr_pick;
  write_stage_t         wr_picked;
  done_ack_t            wr_entry;
  logic                 trk_wr_ready;
  logic                 pick_table_wr;
  logic                 last_wr_table_q;
  logic                 stage_valid_q;
  write_stage_t         stage_q;
  logic                 stage_load;
  logic                 wr_valid_q;
  sf_write_t            wr_q;
  logic                 wr_load;

  logic                 release_grant_valid;
  tracker_t             release_index;
  logic         [N-1:0] release_pick;
  logic                 trk_release_ready;
  logic                 pick_table_release;
  logic                 last_release_table_q;
  logic                 release_valid_q;
  hid_t                 release_hid_q;

  // Write stage
  sph_engine_arb #(
      .N(N)
  ) u_wr_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_i       (wr_req_i),
      .priority_valid_i(1'b0),
      .priority_index_i('0),
      .ready_i         (trk_wr_ready),
      .valid_o         (wr_grant_valid),
      .index_o         (wr_index),
      .pick_o          (wr_pick),
      .accept_o        (wr_accept_o)
  );

  // The tracker's fields are picked by the one-hot grant, which keeps the
  // index's encode and decode off the paths from the arbiter
  always_comb begin
    wr_picked = '0;
    wr_entry  = '0;
    for (int t = 0; t < N; t++) begin
      wr_picked.write = wr_picked.write | (wr_pick[t] && wr_write_i[t]);
      wr_picked.handoff = wr_picked.handoff | (wr_pick[t] && wr_handoff_i[t]);
      wr_picked.line = wr_picked.line | (wr_pick[t] ? line_i[t] : '0);
      wr_picked.way = wr_picked.way | (wr_pick[t] ? way_i[t] : '0);
      wr_picked.live = wr_picked.live | (wr_pick[t] ? live_i[t] : '0);
      wr_entry = wr_entry | (wr_pick[t] ? entry_i[t] : '0);
    end
    wr_picked.hid = hid_t'(wr_index);
    wr_picked.next_hid = done_ack_hid(wr_entry);
  end

  assign wr_load = !wr_valid_q || wr_ready_i;
  assign stage_load = !stage_valid_q || wr_load;
  assign pick_table_wr = table_wr_valid_i && (!wr_grant_valid || !last_wr_table_q);
  assign trk_wr_ready = stage_load && !pick_table_wr;
  assign table_wr_ready_o = stage_load && pick_table_wr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_q <= '0;
      last_wr_table_q <= 1'b0;
    end else if (stage_load) begin
      stage_valid_q <= wr_grant_valid || table_wr_valid_i;
      if (wr_grant_valid || table_wr_valid_i) begin
        last_wr_table_q <= pick_table_wr;
      end
      if (pick_table_wr) begin
        stage_q <= '{
            hid: done_ack_hid(table_wr_entry_i),
            write: 1'b0,
            handoff: 1'b0,
            next_hid: '0,
            line: table_wr_line_i,
            way: table_wr_way_i,
            live: '0
        };
      end else if (wr_grant_valid) begin
        stage_q <= wr_picked;
      end
    end
  end

  // Encode stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
      wr_q <= '0;
    end else if (wr_load) begin
      wr_valid_q <= stage_valid_q;
      if (stage_valid_q) begin
        wr_q <= '{
            hid: stage_q.hid,
            write: stage_q.write,
            handoff: stage_q.handoff,
            next_hid: stage_q.handoff ? stage_q.next_hid : '0,
            line: stage_q.line,
            way: stage_q.way,
            dir: stage_q.write ? dir_encode(stage_q.live) : '0
        };
      end
    end
  end

  assign wr_valid_o = wr_valid_q;
  assign wr_o = wr_q;

  // Release port. A done-ack entry is never the target of an eviction, so
  // its release always goes.
  sph_engine_arb #(
      .N(N)
  ) u_release_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_i       (release_req_i),
      .priority_valid_i(1'b0),
      .priority_index_i('0),
      .ready_i         (trk_release_ready),
      .valid_o         (release_grant_valid),
      .index_o         (release_index),
      .pick_o          (release_pick),
      .accept_o        (release_accept_o)
  );

  assign pick_table_release = table_release_valid_i &&
      (!release_grant_valid || !last_release_table_q);
  assign trk_release_ready = !pick_table_release;
  assign table_release_ready_o = pick_table_release;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
      release_hid_q <= '0;
      last_release_table_q <= 1'b0;
    end else begin
      if (release_grant_valid || table_release_valid_i) begin
        last_release_table_q <= pick_table_release;
      end
      if (pick_table_release) begin
        release_valid_q <= 1'b1;
        release_hid_q   <= done_ack_hid(table_release_entry_i);
      end else begin
        release_valid_q <= release_grant_valid && ((release_pick & absorb_hit_i) == '0);
        release_hid_q   <= hid_t'(release_index);
      end
    end
  end

  assign release_valid_o = release_valid_q;
  assign release_hid_o   = release_hid_q;

  `SPH_ASSERT_STABLE(wr_stable_a, wr_valid_o, wr_ready_i, wr_o, clk_i, rst_ni)
  `SPH_ASSERT(encode_matches_serial_a, stage_valid_q |-> dir_encode(stage_q.live
                                       ) == dir_encode_serial(stage_q.live), clk_i, rst_ni)

endmodule
