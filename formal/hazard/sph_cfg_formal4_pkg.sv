// Reduced build for the second hazard proof: 4 trackers, the 4 slots and 1
// done-ack entry, so three trackers can wait behind a slot on one line. Lines
// as in the 2-tracker proof.
package sph_cfg_pkg;

  localparam int unsigned BUILD_ID = 2;
  localparam int unsigned NUM_AGENTS = 2;
  localparam int unsigned NUM_TRACKERS = 4;
  localparam int unsigned SF_WAYS = 2;
  localparam int unsigned WB_ENTRIES = 16;
  localparam int unsigned NUM_DONE_ACKS = 1;
  localparam int unsigned SF_BANKS = 2;
  localparam bit SF_POINTER_MODE = 1'b0;
  localparam int unsigned SLICE_BITS = 29;

endpackage
