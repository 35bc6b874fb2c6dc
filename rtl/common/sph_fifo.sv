// Synchronous FIFO in flops, with the head entry in its own output register
module sph_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_i,
    input  logic [  WIDTH-1:0] data_i,
    output logic               full_o,
    input  logic               pop_i,
    output logic [  WIDTH-1:0] data_o,
    output logic               empty_o,
    output logic [COUNT_W-1:0] count_o
);

  `include "sph_assert.svh"

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [PTR_W-1:0] read_ptr_q, read_ptr_d;
  logic [PTR_W-1:0] write_ptr_q, write_ptr_d;
  logic [PTR_W-1:0] second_ptr;
  logic [COUNT_W-1:0] count_q, count_d;
  logic [WIDTH-1:0] head_q, head_d;
  logic [WIDTH-1:0] second_entry;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers and occupancy
  always_comb begin
    read_ptr_d = read_ptr_q;
    write_ptr_d = write_ptr_q;
    count_d = count_q;
    if (push_i) begin
      write_ptr_d = next_ptr(write_ptr_q);
    end
    if (pop_i) begin
      read_ptr_d = next_ptr(read_ptr_q);
    end
    case ({
      push_i, pop_i
    })
      2'b10:   count_d = count_q + 1'b1;
      2'b01:   count_d = count_q - 1'b1;
      default: count_d = count_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else begin
      read_ptr_q <= read_ptr_d;
      write_ptr_q <= write_ptr_d;
      count_q <= count_d;
    end
  end

  // Storage is not reset; only occupied entries are read. Every access compares
  // the pointer with each index, so a depth that is not a power of two is never
  // accessed past its end.
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (push_i && write_ptr_q == PTR_W'(i)) begin
        mem_q[i] <= data_i;
      end
    end
  end

  // Entry behind the head, which may be arriving in this cycle
  assign second_ptr = next_ptr(read_ptr_q);

  always_comb begin
    second_entry = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (second_ptr == PTR_W'(i)) begin
        second_entry = mem_q[i];
      end
    end
    if (push_i && write_ptr_q == second_ptr) begin
      second_entry = data_i;
    end
  end

  // Head register, so that data_o leaves straight from a flop. An empty FIFO's
  // head takes the input whether or not it is pushed, which keeps the push,
  // often a late handshake, off the head's select. data_o means nothing while
  // the FIFO is empty.
  always_comb begin
    head_d = head_q;
    if (pop_i) begin
      head_d = second_entry;
    end else if (count_q == '0) begin
      head_d = data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    head_q <= head_d;
  end

  assign data_o  = head_q;
  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == COUNT_W'(DEPTH));
  assign count_o = count_q;

  `SPH_ASSERT(no_overflow_a, !(push_i && full_o && !pop_i), clk_i, rst_ni)
  `SPH_ASSERT(no_underflow_a, !(pop_i && empty_o), clk_i, rst_ni)
  `SPH_ASSERT(pointers_in_range_a, int'(read_ptr_q) < DEPTH && int'(write_ptr_q) < DEPTH, clk_i,
              rst_ni)

`ifndef SYNTHESIS
  logic [WIDTH-1:0] stored_head;

  always_comb begin
    stored_head = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (read_ptr_q == PTR_W'(i)) begin
        stored_head = mem_q[i];
      end
    end
  end

  `SPH_ASSERT(head_matches_storage_a, !empty_o |-> head_q === stored_head, clk_i, rst_ni)
`endif

endmodule
