// Credit return for one inbound link buffer
module sph_ingress_credit #(
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic link_up_i,
    input  logic slot_freed_i,
    output logic credit_o
);

  `include "sph_assert.svh"

  logic [COUNT_W-1:0] owed_q, owed_d;

  // The whole buffer is owed while the link is down, and handed out one
  // credit a cycle once it is up.
  assign credit_o = link_up_i && (owed_q != '0);

  always_comb begin
    owed_d = owed_q;
    if (!link_up_i) begin
      owed_d = COUNT_W'(DEPTH);
    end else begin
      case ({
        slot_freed_i, credit_o
      })
        2'b10:   owed_d = owed_q + 1'b1;
        2'b01:   owed_d = owed_q - 1'b1;
        default: owed_d = owed_q;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= COUNT_W'(DEPTH);
    end else begin
      owed_q <= owed_d;
    end
  end

  `SPH_ASSERT(owed_in_range_a, owed_q <= COUNT_W'(DEPTH), clk_i, rst_ni)
  `SPH_ASSERT(no_free_while_down_a, !(slot_freed_i && !link_up_i), clk_i, rst_ni)

endmodule
