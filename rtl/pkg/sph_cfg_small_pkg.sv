// Small build: 8 agents, 16 trackers, 4096 x 8 snoop filter
package sph_cfg_pkg;

  localparam int unsigned BUILD_ID = 1;
  localparam int unsigned NUM_AGENTS = 8;
  localparam int unsigned NUM_TRACKERS = 16;
  localparam int unsigned SF_WAYS = 8;
  localparam int unsigned WB_ENTRIES = 16;
  localparam int unsigned PARK_ENTRIES = 24;
  localparam int unsigned NUM_DONE_ACKS = 4;
  localparam int unsigned SF_BANKS = 2;
  localparam bit SF_POINTER_MODE = 1'b0;
  localparam int unsigned SLICE_BITS = 1;

endpackage
