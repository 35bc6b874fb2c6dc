// Reduced build for the tracker proof: three agents in pointer mode, so that a
// plan can snoop an owner and a sharer apart from the requester, and a
// count-mode entry can be handed to the tracker
package sph_cfg_pkg;

  localparam int unsigned BUILD_ID = 2;
  localparam int unsigned NUM_AGENTS = 3;
  localparam int unsigned NUM_TRACKERS = 2;
  localparam int unsigned SF_WAYS = 2;
  localparam int unsigned WB_ENTRIES = 16;
  localparam int unsigned NUM_DONE_ACKS = 2;
  localparam int unsigned SF_BANKS = 2;
  localparam bit SF_POINTER_MODE = 1'b1;
  localparam int unsigned SLICE_BITS = 1;

endpackage
