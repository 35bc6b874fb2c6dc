// Reduced build for the hazard proof: 2 trackers, the 4 slots and 1 done-ack
// entry, enough for a line with a slot or done-ack entry at its head and both
// trackers waiting. The wide slice field leaves 13 line bits in the CAM, which
// is all the proof needs to tell its four lines apart and keeps the state small.
package sph_cfg_pkg;

  localparam int unsigned BUILD_ID = 2;
  localparam int unsigned NUM_AGENTS = 2;
  localparam int unsigned NUM_TRACKERS = 2;
  localparam int unsigned SF_WAYS = 2;
  localparam int unsigned WB_ENTRIES = 16;
  localparam int unsigned NUM_DONE_ACKS = 1;
  localparam int unsigned SF_BANKS = 2;
  localparam bit SF_POINTER_MODE = 1'b0;
  localparam int unsigned SLICE_BITS = 29;

endpackage
