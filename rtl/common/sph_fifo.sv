// Synchronous FIFO in flops with registered output
module sph_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_i,
    input  logic [WIDTH-1:0]   data_i,
    output logic               full_o,
    input  logic               pop_i,
    output logic [WIDTH-1:0]   data_o,
    output logic               empty_o,
    output logic [COUNT_W-1:0] count_o
);

  `include "sph_assert.svh"

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [PTR_W-1:0] read_ptr_q, read_ptr_d;
  logic [PTR_W-1:0] write_ptr_q, write_ptr_d;
  logic [COUNT_W-1:0] count_q, count_d;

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
    case ({push_i, pop_i})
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

  // Storage is not reset; only occupied entries are read
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[write_ptr_q] <= data_i;
    end
  end

  assign data_o = mem_q[read_ptr_q];
  assign empty_o = (count_q == '0);
  assign full_o = (count_q == COUNT_W'(DEPTH));
  assign count_o = count_q;

  `SPH_ASSERT(no_overflow_a, !(push_i && full_o && !pop_i), clk_i, rst_ni)
  `SPH_ASSERT(no_underflow_a, !(pop_i && empty_o), clk_i, rst_ni)

endmodule
