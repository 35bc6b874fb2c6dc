// Atomic add, swap and compare-swap on one 256-bit beat of a line. Only the
// beat that holds byte offset word x 4 is changed, and every other beat passes
// through with the same five-cycle latency. The old word is selected in a
// stage of its own. The next stage adds the operand in 16-bit pieces, each
// once without and once with a carry in, the stage after that chains the
// pieces by their carries, and the last stage inserts the result.
module sph_atomic_alu
  import sph_cfg_pkg::*;
  import sph_pkg::*;
#(
    parameter int unsigned SIDE_W = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      valid_i,
    input logic                      apply_i,
    input logic                      beat_i,
    input atomic_args_t              args_i,
    input data_t                     data_i,
    input logic         [SIDE_W-1:0] side_i,

    output logic               valid_o,
    output logic               beat_o,
    output data_t              data_o,
    output logic  [SIDE_W-1:0] side_o
);

  `include "sph_assert.svh"

  localparam int unsigned HALF_W = 32;
  localparam int unsigned BEAT_WORDS = DATA_W / HALF_W;
  localparam int unsigned WORD_W = $clog2(BEAT_WORDS);

  localparam int unsigned PIECE_W = 16;
  localparam int unsigned PIECES = 64 / PIECE_W;

  typedef logic [HALF_W-1:0] half_t;
  typedef logic [WORD_W-1:0] word_t;

  // Input stage
  logic valid_q;
  logic hit_q;
  logic beat_q;
  atomic_op_e op_q;
  logic wide_q;
  word_t word_q;
  logic [63:0] operand_q;
  logic [63:0] compare_q;
  data_t data_q;
  logic [SIDE_W-1:0] side_q;

  // Select stage
  half_t old_low;
  half_t old_high;

  logic valid_select_q;
  logic hit_select_q;
  logic beat_select_q;
  atomic_op_e op_select_q;
  logic wide_select_q;
  word_t word_select_q;
  logic [63:0] operand_select_q;
  logic [63:0] compare_select_q;
  half_t selected_low_q;
  half_t selected_high_q;
  data_t data_select_q;
  logic [SIDE_W-1:0] side_select_q;

  // Add stage
  logic [63:0] selected;
  logic [PIECES-1:0][PIECE_W:0] piece_sum;
  logic [PIECES-1:0][PIECE_W:0] piece_sum_carry;

  logic valid_add_q;
  logic hit_add_q;
  logic beat_add_q;
  atomic_op_e op_add_q;
  logic wide_add_q;
  word_t word_add_q;
  logic [63:0] operand_add_q;
  half_t old_low_add_q;
  half_t old_high_add_q;
  logic [PIECES-1:0][PIECE_W:0] piece_sum_q;
  logic [PIECES-1:0][PIECE_W:0] piece_sum_carry_q;
  logic low_equal_q;
  logic high_equal_q;
  data_t data_add_q;
  logic [SIDE_W-1:0] side_add_q;

  // Carry stage
  logic [PIECES-1:0][PIECE_W-1:0] sum;
  logic carry;

  logic valid_low_q;
  logic hit_low_q;
  logic beat_low_q;
  atomic_op_e op_low_q;
  logic wide_low_q;
  word_t word_low_q;
  logic [63:0] operand_low_q;
  half_t old_low_q;
  half_t old_high_q;
  half_t sum_low_q;
  half_t sum_high_q;
  logic match_q;
  data_t data_low_q;
  logic [SIDE_W-1:0] side_low_q;

  // Result stage
  half_t new_low;
  half_t new_high;
  data_t data_new;

  logic valid_out_q;
  logic beat_out_q;
  data_t data_out_q;
  logic [SIDE_W-1:0] side_out_q;

  // For 8 bytes the low bit of word is ignored, so the operand never
  // straddles a beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      hit_q   <= 1'b0;
    end else begin
      valid_q <= valid_i;
      hit_q   <= valid_i && apply_i && (beat_i == args_i.word[WORD_W]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      beat_q <= beat_i;
      op_q <= args_i.op;
      wide_q <= args_i.wide;
      word_q <= args_i.wide ? {args_i.word[WORD_W-1:1], 1'b0} : args_i.word[WORD_W-1:0];
      operand_q <= args_i.operand;
      compare_q <= args_i.compare;
      data_q <= data_i;
      side_q <= side_i;
    end
  end

  // Old value
  always_comb begin
    old_low  = data_q[word_q*HALF_W+:HALF_W];
    old_high = data_q[{word_q[WORD_W-1:1], 1'b1}*HALF_W+:HALF_W];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_select_q <= 1'b0;
      hit_select_q   <= 1'b0;
    end else begin
      valid_select_q <= valid_q;
      hit_select_q   <= valid_q && hit_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q) begin
      beat_select_q <= beat_q;
      op_select_q <= op_q;
      wide_select_q <= wide_q;
      word_select_q <= word_q;
      operand_select_q <= operand_q;
      compare_select_q <= compare_q;
      selected_low_q <= old_low;
      selected_high_q <= old_high;
      data_select_q <= data_q;
      side_select_q <= side_q;
    end
  end

  // Adds in pieces and compares
  assign selected = {selected_high_q, selected_low_q};

  always_comb begin
    for (int p = 0; p < PIECES; p++) begin
      piece_sum[p] = {1'b0, selected[p*PIECE_W+:PIECE_W]} +
          {1'b0, operand_select_q[p*PIECE_W+:PIECE_W]};
      piece_sum_carry[p] = {1'b0, selected[p*PIECE_W+:PIECE_W]} +
          {1'b0, operand_select_q[p*PIECE_W+:PIECE_W]} + (PIECE_W + 1)'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_add_q <= 1'b0;
      hit_add_q   <= 1'b0;
    end else begin
      valid_add_q <= valid_select_q;
      hit_add_q   <= valid_select_q && hit_select_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_select_q) begin
      beat_add_q <= beat_select_q;
      op_add_q <= op_select_q;
      wide_add_q <= wide_select_q;
      word_add_q <= word_select_q;
      operand_add_q <= operand_select_q;
      old_low_add_q <= selected_low_q;
      old_high_add_q <= selected_high_q;
      piece_sum_q <= piece_sum;
      piece_sum_carry_q <= piece_sum_carry;
      low_equal_q <= (selected_low_q == compare_select_q[HALF_W-1:0]);
      high_equal_q <= (selected_high_q == compare_select_q[63:HALF_W]);
      data_add_q <= data_select_q;
      side_add_q <= side_select_q;
    end
  end

  // Carry chain over the pieces
  always_comb begin
    carry = 1'b0;
    for (int p = 0; p < PIECES; p++) begin
      sum[p] = carry ? piece_sum_carry_q[p][PIECE_W-1:0] : piece_sum_q[p][PIECE_W-1:0];
      carry  = carry ? piece_sum_carry_q[p][PIECE_W] : piece_sum_q[p][PIECE_W];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_low_q <= 1'b0;
      hit_low_q   <= 1'b0;
    end else begin
      valid_low_q <= valid_add_q;
      hit_low_q   <= valid_add_q && hit_add_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_add_q) begin
      beat_low_q <= beat_add_q;
      op_low_q <= op_add_q;
      wide_low_q <= wide_add_q;
      word_low_q <= word_add_q;
      operand_low_q <= operand_add_q;
      old_low_q <= old_low_add_q;
      old_high_q <= old_high_add_q;
      sum_low_q <= sum[HALF_W/PIECE_W-1:0];
      sum_high_q <= sum[PIECES-1:HALF_W/PIECE_W];
      match_q <= low_equal_q && (high_equal_q || !wide_add_q);
      data_low_q <= data_add_q;
      side_low_q <= side_add_q;
    end
  end

  // Result and insert
  always_comb begin
    new_low  = old_low_q;
    new_high = old_high_q;
    unique case (op_low_q)
      ATOMIC_ADD: begin
        new_low  = sum_low_q;
        new_high = sum_high_q;
      end
      ATOMIC_SWAP: begin
        new_low  = operand_low_q[HALF_W-1:0];
        new_high = operand_low_q[63:HALF_W];
      end
      ATOMIC_CAS: begin
        if (match_q) begin
          new_low  = operand_low_q[HALF_W-1:0];
          new_high = operand_low_q[63:HALF_W];
        end
      end
      // The unused op code writes the old value back
      default: ;
    endcase
  end

  always_comb begin
    data_new = data_low_q;
    if (hit_low_q) begin
      data_new[word_low_q*HALF_W+:HALF_W] = new_low;
      if (wide_low_q) begin
        data_new[{word_low_q[WORD_W-1:1], 1'b1}*HALF_W+:HALF_W] = new_high;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_out_q <= 1'b0;
    end else begin
      valid_out_q <= valid_low_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_low_q) begin
      beat_out_q <= beat_low_q;
      data_out_q <= data_new;
      side_out_q <= side_low_q;
    end
  end

  assign valid_o = valid_out_q;
  assign beat_o  = beat_out_q;
  assign data_o  = data_out_q;
  assign side_o  = side_out_q;

  // Assertions
  `SPH_ASSERT(wide_even_a, (hit_low_q && wide_low_q) |-> !word_low_q[0], clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(valid_known_a, valid_i, clk_i, rst_ni)

endmodule
