// Park queue of requests that found no tracker, kept in arrival order. Lane R
// writes the tail and takes the head. In a RAM build we read the head ahead
// every cycle from the pointer it will have next cycle, so a head taken in one
// cycle is replaced in the next. A tail write into the row being read that
// cycle is passed through, because the macro returns nothing defined then.
module sph_ingress_park
  import sph_cfg_pkg::*;
  import sph_pkg::*;
#(
    parameter  int unsigned ENTRIES = PARK_ENTRIES,
    parameter  bit          USE_RAM = (ENTRIES > 32),
    localparam int unsigned COUNT_W = $clog2(ENTRIES + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic      push_i,
    input park_req_t push_req_i,

    input  logic      pop_i,
    output logic      head_valid_o,
    output park_req_t head_o,

    output logic [COUNT_W-1:0] used_o
);

  `include "sph_assert.svh"

  localparam int unsigned PTR_W = $clog2(ENTRIES);

  typedef logic [PTR_W-1:0] ptr_t;

  function automatic ptr_t next_ptr(ptr_t ptr);
    return (ptr == ptr_t'(ENTRIES - 1)) ? '0 : ptr + 1'b1;
  endfunction

  ptr_t head_q, head_d;
  ptr_t head_next_q;
  ptr_t tail_q;
  logic [COUNT_W-1:0] used_q, used_d;

  // Pointers and occupancy
  assign head_d = pop_i ? head_next_q : head_q;

  always_comb begin
    used_d = used_q;
    case ({
      push_i, pop_i
    })
      2'b10:   used_d = used_q + 1'b1;
      2'b01:   used_d = used_q - 1'b1;
      default: used_d = used_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      head_next_q <= ptr_t'(1);
      tail_q <= '0;
      used_q <= '0;
    end else begin
      head_q <= head_d;
      head_next_q <= next_ptr(head_d);
      if (push_i) begin
        tail_q <= next_ptr(tail_q);
      end
      used_q <= used_d;
    end
  end

  assign head_valid_o = (used_q != '0);
  assign used_o = used_q;

  if (USE_RAM) begin : gen_ram

    logic [$bits(park_req_t)-1:0] rd_data;
    logic pass_q;
    park_req_t pass_req_q;

    sph_ram_1r1w #(
        .WIDTH($bits(park_req_t)),
        .DEPTH(ENTRIES)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (push_i),
        .wr_addr_i(tail_q),
        .wr_data_i(push_req_i),
        .rd_en_i  (1'b1),
        .rd_addr_i(head_d),
        .rd_data_o(rd_data)
    );

    // Pass-through of a tail write into the row read ahead
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pass_q <= 1'b0;
      end else begin
        pass_q <= push_i && (tail_q == head_d);
      end
    end

    always_ff @(posedge clk_i) begin
      if (push_i) begin
        pass_req_q <= push_req_i;
      end
    end

    assign head_o = pass_q ? pass_req_q : park_req_t'(rd_data);

  end else begin : gen_flops

    park_req_t entry_q[ENTRIES];

    // Storage is not reset, only occupied entries are read
    always_ff @(posedge clk_i) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (push_i && tail_q == ptr_t'(i)) begin
          entry_q[i] <= push_req_i;
        end
      end
    end

    always_comb begin
      head_o = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        if (head_q == ptr_t'(i)) begin
          head_o = entry_q[i];
        end
      end
    end

  end

  `SPH_ASSERT(no_push_when_full_a, !(push_i && used_q == COUNT_W'(ENTRIES)), clk_i, rst_ni)
  `SPH_ASSERT(no_pop_when_empty_a, !(pop_i && used_q == '0), clk_i, rst_ni)
  `SPH_ASSERT(head_next_follows_a, head_next_q == next_ptr(head_q), clk_i, rst_ni)
  `SPH_ASSERT(pointers_match_count_a,
              (32'(tail_q) + ENTRIES - 32'(head_q)) % ENTRIES == 32'(used_q) % ENTRIES, clk_i,
              rst_ni)

`ifndef SYNTHESIS
  // Arrival order: every head taken is the oldest request written
  park_req_t written_q[$];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q.delete();
    end else begin
      if (pop_i) begin
        head_in_order_a :
        assert (written_q.size() != 0 && head_o == written_q[0])
        else $error("%m: park head is not the oldest parked request");
        if (written_q.size() != 0) begin
          void'(written_q.pop_front());
        end
      end
      if (push_i) begin
        written_q.push_back(push_req_i);
      end
    end
  end
`endif

endmodule
