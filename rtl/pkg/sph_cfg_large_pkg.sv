// Large build: 32 agents, 64 trackers, 4096 x 16 snoop filter
package sph_cfg_pkg;

  localparam int unsigned BUILD_ID = 0;
  localparam int unsigned NUM_AGENTS = 32;
  localparam int unsigned NUM_TRACKERS = 64;
  localparam int unsigned SF_WAYS = 16;
  localparam int unsigned WB_ENTRIES = 32;
  localparam int unsigned PARK_ENTRIES = 96;
  localparam int unsigned NUM_DONE_ACKS = 16;
  localparam int unsigned SF_BANKS = 4;
  localparam bit SF_POINTER_MODE = 1'b1;
  localparam int unsigned SLICE_BITS = 2;

endpackage
