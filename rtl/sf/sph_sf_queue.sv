// Bank operation queue: several ordered pushes a cycle, one pop, head bypass when empty
module sph_sf_queue
  import sph_sf_pkg::*;
#(
    parameter int unsigned DEPTH = OP_QUEUE_DEPTH,
    parameter int unsigned PUSHES = OP_PUSHES,
    parameter int unsigned BYPASS_PUSHES = PUSHES,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PUSH_INDEX_W = (PUSHES > 1) ? $clog2(PUSHES) : 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic   [      PUSHES-1:0] push_i,
    input  sf_op_t [      PUSHES-1:0] push_op_i,
    output logic                      head_valid_o,
    output sf_op_t                    head_o,
    output logic                      head_bypass_o,
    output logic   [PUSH_INDEX_W-1:0] head_push_index_o,
    input  logic                      pop_i,
    output logic   [     COUNT_W-1:0] count_o
);

  `include "sph_assert.svh"

  localparam int unsigned PTR_W = $clog2(DEPTH);

  sf_op_t mem_q[DEPTH];
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic empty;
  logic [PUSHES-1:0] first_push;
  logic [COUNT_W-1:0] push_count;

  assign empty = (count_q == '0);

  // First valid push, used as the head while the queue is empty. Only the
  // first BYPASS_PUSHES ports may pass an empty queue in their own cycle. The
  // others come from late arbiters, so their operations wait one cycle in the
  // queue to keep those arbiters out of the RAM enables.
  always_comb begin
    first_push = '0;
    head_push_index_o = '0;
    for (int p = BYPASS_PUSHES - 1; p >= 0; p--) begin
      if (push_i[p]) begin
        first_push = '0;
        first_push[p] = 1'b1;
        head_push_index_o = PUSH_INDEX_W'(p);
      end
    end
  end

  always_comb begin
    head_bypass_o = empty;
    head_valid_o = empty ? (push_i[BYPASS_PUSHES-1:0] != '0) : 1'b1;
    head_o = mem_q[read_ptr_q];
    if (empty) begin
      head_o = '0;
      for (int p = 0; p < BYPASS_PUSHES; p++) begin
        if (first_push[p]) begin
          head_o = push_op_i[p];
        end
      end
    end
  end

  // Every push is written, a bypassed head too, so the storage enables do not
  // wait for the issue decision. Popping a bypassed head skips its slot.
  always_comb begin
    push_count = '0;
    for (int p = 0; p < PUSHES; p++) begin
      push_count = push_count + COUNT_W'(push_i[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (pop_i) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      write_ptr_q <= write_ptr_q + PTR_W'(push_count);
      count_q <= count_q + push_count - COUNT_W'(pop_i);
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    logic [PTR_W-1:0] slot;
    slot = write_ptr_q;
    for (int p = 0; p < PUSHES; p++) begin
      if (push_i[p]) begin
        mem_q[slot] <= push_op_i[p];
        slot = slot + 1'b1;
      end
    end
  end

  assign count_o = count_q;

  `SPH_ASSERT(no_overflow_a, int'(count_q) + int'(push_count) <= int'(DEPTH), clk_i, rst_ni)
  `SPH_ASSERT(pop_needs_head_a, !pop_i || head_valid_o, clk_i, rst_ni)

  if ((1 << PTR_W) != DEPTH) begin : g_depth_check
    $error("sph_sf_queue depth must be a power of two");
  end

  if (BYPASS_PUSHES < 1 || BYPASS_PUSHES > PUSHES) begin : g_bypass_check
    $error("sph_sf_queue needs 1 to PUSHES bypass ports");
  end

endmodule
