// Reduced build for the write-back stash proof: a two-entry write-back buffer
package sph_cfg_pkg;

  localparam int unsigned BUILD_ID = 2;
  localparam int unsigned NUM_AGENTS = 2;
  localparam int unsigned NUM_TRACKERS = 2;
  localparam int unsigned SF_WAYS = 2;
  localparam int unsigned WB_ENTRIES = 2;
  localparam int unsigned PARK_ENTRIES = 2;
  localparam int unsigned NUM_DONE_ACKS = 2;
  localparam int unsigned SF_BANKS = 2;
  localparam bit SF_POINTER_MODE = 1'b0;
  localparam int unsigned SLICE_BITS = 1;

endpackage
