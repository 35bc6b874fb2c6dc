// Reduced build for the done-ack proof: three entries, so a completion and a
// forward can be named in one cycle while an entry waits behind two others at
// the snoop filter and the hazard unit.
package sph_cfg_pkg;

  localparam int unsigned BUILD_ID = 2;
  localparam int unsigned NUM_AGENTS = 2;
  localparam int unsigned NUM_TRACKERS = 2;
  localparam int unsigned SF_WAYS = 2;
  localparam int unsigned WB_ENTRIES = 16;
  localparam int unsigned NUM_DONE_ACKS = 3;
  localparam int unsigned SF_BANKS = 2;
  localparam bit SF_POINTER_MODE = 1'b0;
  localparam int unsigned SLICE_BITS = 1;

endpackage
