// Proof top for the park's order: each request written carries its number in
// txn, and every head taken must carry the next number to leave. PARK_RAM
// selects the RAM form with its read-ahead and pass-through.
module sph_park_formal
  import sph_cfg_pkg::*;
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input logic pop_i
);

  `include "sph_assert.svh"
  `include "sph_formal.svh"

  // Three entries, so the pointers wrap at a depth that is not a power of two
  localparam int unsigned ENTRIES = 3;
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
`ifdef PARK_RAM
  localparam bit USE_RAM = 1'b1;
`else
  localparam bit USE_RAM = 1'b0;
`endif

  `SPH_FORMAL_RESET_ONCE(clk_i, rst_ni)

  txn_t written_q;
  txn_t taken_q;
  park_req_t push_req;
  logic head_valid;
  park_req_t head;
  logic [COUNT_W-1:0] used;

  always_comb begin
    push_req = '0;
    push_req.txn = written_q;
  end

  sph_ingress_park #(
      .ENTRIES(ENTRIES),
      .USE_RAM(USE_RAM)
  ) u_park (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_i),
      .push_req_i  (push_req),
      .pop_i       (pop_i),
      .head_valid_o(head_valid),
      .head_o      (head),
      .used_o      (used)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      taken_q <= '0;
    end else begin
      if (push_i) begin
        written_q <= written_q + 1'b1;
      end
      if (pop_i) begin
        taken_q <= taken_q + 1'b1;
      end
    end
  end

  logic out_of_order;
  logic count_wrong;

  assign out_of_order = pop_i && head.txn != taken_q;
  assign count_wrong = txn_t'(written_q - taken_q) != txn_t'(used) || head_valid != (used != '0);

  `SPH_ASSERT(arrival_order_a, !out_of_order, clk_i, rst_ni)
  `SPH_ASSERT(count_matches_a, !count_wrong, clk_i, rst_ni)
  `SPH_COVER(full_c, used == COUNT_W'(ENTRIES), clk_i, rst_ni)

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (!(push_i && used == COUNT_W'(ENTRIES)));
      assume (!(pop_i && used == '0));
      assert (!out_of_order);
      assert (!count_wrong);
    end
  end
`endif

endmodule
