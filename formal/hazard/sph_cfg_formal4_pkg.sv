// Reduced build for the bounded hazard check: 4 trackers, the 4 slots and 1
// done-ack entry. With 4 trackers lane R can search in 8 cycles in a row, so a
// claim reaches its bound and stalls lane R. Lines as in the complete proof.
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
