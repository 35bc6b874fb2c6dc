// Busy-way records, one per home id, and the busy masks of each bank's read
//
// A record is set by a lookup result that reserves a way and cleared when its
// home id's write or release is accepted. A completion write with handoff set
// moves the record to the done-ack entry instead. Each bank registers the
// record matches of its read candidate's set in every cycle that can start a
// read, and holds them while a replay is in progress, so the masks it uses
// later are the ones at the read even if a record clears meanwhile.
module sph_sf_busy
  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_sf_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     set_valid_i,
    input  hid_t                     set_hid_i,
    input  bank_t                    set_bank_i,
    input  bank_set_t                set_bank_set_i,
    input  way_t                     set_way_i,
    input  logic                     clear_valid_i,
    input  hid_t                     clear_hid_i,
    input  logic                     handoff_i,
    input  hid_t                     handoff_to_i,
    input  logic      [SF_BANKS-1:0] query_i,
    input  bank_set_t [SF_BANKS-1:0] query_set_i,
    output way_mask_t [SF_BANKS-1:0] busy_o,
    // Ways held by trackers and slots, whose entries are not final yet
    output way_mask_t [SF_BANKS-1:0] live_o,
    output logic                     clear_found_o,
    output bank_t                    clear_bank_o,
    output bank_set_t                clear_bank_set_o,
    output way_t                     clear_way_o
);

  `include "sph_assert.svh"

  typedef struct packed {
    logic      valid;
    bank_t     bank;
    bank_set_t set;
    way_t      way;
  } record_t;

  record_t [NUM_HOME_IDS-1:0] record_q;
  logic [SF_BANKS-1:0][NUM_HOME_IDS-1:0] match_q;

  // Record of the writing home id
  record_t clear_record;

  always_comb begin
    clear_record = '0;
    for (int r = 0; r < NUM_HOME_IDS; r++) begin
      if (clear_hid_i == hid_t'(r)) begin
        clear_record = record_q[r];
      end
    end
  end

  assign clear_found_o = clear_record.valid;
  assign clear_bank_o = clear_record.bank;
  assign clear_bank_set_o = clear_record.set;
  assign clear_way_o = clear_record.way;

  // Records. The way field is kept when a record clears, because a mask
  // registered before the clear still names the record.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q <= '0;
    end else begin
      for (int r = 0; r < NUM_HOME_IDS; r++) begin
        if (clear_valid_i && clear_hid_i == hid_t'(r)) begin
          record_q[r].valid <= 1'b0;
        end
        if (clear_valid_i && handoff_i && clear_record.valid && handoff_to_i == hid_t'(r)) begin
          record_q[r] <= clear_record;
        end
        if (set_valid_i && set_hid_i == hid_t'(r)) begin
          record_q[r] <= '{valid: 1'b1, bank: set_bank_i, set: set_bank_set_i, way: set_way_i};
        end
      end
    end
  end

  // Matches at the read
  for (genvar b = 0; b < SF_BANKS; b++) begin : g_bank
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        match_q[b] <= '0;
      end else if (query_i[b]) begin
        for (int r = 0; r < NUM_HOME_IDS; r++) begin
          match_q[b][r] <= record_q[r].valid && record_q[r].bank == bank_t'(b)
              && record_q[r].set == query_set_i[b];
        end
      end
    end

    always_comb begin
      busy_o[b] = '0;
      live_o[b] = '0;
      for (int r = 0; r < NUM_HOME_IDS; r++) begin
        if (match_q[b][r]) begin
          busy_o[b][record_q[r].way] = 1'b1;
          if (r < DONE_ACK_HID_BASE) begin
            live_o[b][record_q[r].way] = 1'b1;
          end
        end
      end
    end
  end

  `SPH_ASSERT(set_hid_range_a, !set_valid_i || int'(set_hid_i) < NUM_HOME_IDS, clk_i, rst_ni)
  `SPH_ASSERT(clear_hid_range_a, !clear_valid_i || int'(clear_hid_i) < NUM_HOME_IDS, clk_i, rst_ni)
  `SPH_ASSERT(no_set_and_clear_a, !(set_valid_i && clear_valid_i && set_hid_i == clear_hid_i),
              clk_i, rst_ni)
  // verilog_format: off
  `SPH_ASSERT(handoff_to_done_ack_a, !(clear_valid_i && handoff_i) || hid_is_done_ack(handoff_to_i),
              clk_i, rst_ni)
  // verilog_format: on
  `SPH_ASSERT(lookups_from_trackers_a, !set_valid_i || hid_is_tracker(set_hid_i), clk_i, rst_ni)

endmodule
