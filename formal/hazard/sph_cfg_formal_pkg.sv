// Reduced build for the hazard proof: 4 trackers and 4 slots
package sph_cfg_pkg;

  localparam int unsigned BUILD_ID = 2;
  localparam int unsigned NUM_AGENTS = 2;
  localparam int unsigned NUM_TRACKERS = 4;
  localparam int unsigned SF_WAYS = 2;
  localparam int unsigned SF_BANKS = 2;
  localparam bit SF_POINTER_MODE = 1'b0;
  localparam int unsigned SLICE_BITS = 1;

endpackage
