// Error log FIFO that takes several records per cycle, with its overflow count
//
// Every source may offer a record in the same cycle and none can be held
// back, so the records of a cycle are ranked in source order and written to
// consecutive free entries. Records that find no free entry are counted in
// overflow_o, which saturates. A pop removes the head that software saw, and
// records of the same cycle do not use the entry it frees, which keeps the pop
// out of the paths into the overflow count.
module sph_err_log
  import sph_cfg_pkg::*;
  import sph_pkg::*;
#(
    parameter  int unsigned NUM_SOURCES = 11,
    parameter  int unsigned DEPTH       = 8,
    parameter  int unsigned OVERFLOW_W  = 16,
    localparam int unsigned LEVEL_W     = $clog2(DEPTH + 1)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic       [NUM_SOURCES-1:0] valid_i,
    input  err_event_t [NUM_SOURCES-1:0] record_i,
    input  logic                         pop_i,
    input  logic                         clear_overflow_i,
    output logic                         empty_o,
    output err_event_t                   head_o,
    output logic       [    LEVEL_W-1:0] level_o,
    output logic                         lost_o,
    output logic       [ OVERFLOW_W-1:0] overflow_o
);

  `include "sph_assert.svh"

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_MAX = (NUM_SOURCES > DEPTH) ? NUM_SOURCES : DEPTH;
  localparam int unsigned LOW_W = $clog2(NUM_SOURCES + 1);
  localparam int unsigned HIGH_W = OVERFLOW_W - LOW_W;

  // The write pointer is one-hot and the free entries are a thermometer code
  // (bit k set while more than k entries are free), so the selects below
  // take them straight from the flops
  err_event_t entry_q[DEPTH];
  logic [PTR_W-1:0] read_ptr_q, read_ptr_d;
  logic [DEPTH-1:0] write_ptr_q, write_ptr_d;
  logic [DEPTH-1:0] free_q, free_d;
  logic [ LOW_W-1:0] overflow_low_q;
  logic [HIGH_W-1:0] overflow_high_q;
  logic overflow_carry_q, overflow_carry_d;
  logic [OVERFLOW_W-1:0] overflow_d;

  logic do_pop;
  logic [DEPTH:0] free_exact;
  logic [DEPTH-1:0] below[NUM_SOURCES];
  logic [COUNT_MAX:0] offered;
  logic [NUM_SOURCES:0] offered_exact;
  logic [DEPTH-1:0] accepted;
  logic [DEPTH:0] accepted_exact;
  logic [DEPTH-1:0] free_after;
  logic [DEPTH-1:0] rank_exact[NUM_SOURCES];
  logic [DEPTH-1:0] at_distance[DEPTH];
  logic [DEPTH-1:0] entry_free;
  logic [NUM_SOURCES-1:0] entry_select[DEPTH];
  err_event_t entry_record[DEPTH];
  logic [LOW_W-1:0] lost_if[NUM_SOURCES+1];
  logic [LOW_W:0] low_sum_if[NUM_SOURCES+1];
  logic [LOW_W-1:0] lost_count;
  logic [LOW_W:0] low_sum;
  logic [HIGH_W-1:0] overflow_high;
  logic overflow_high_full;

  assign empty_o = free_q[DEPTH-1];
  assign do_pop = pop_i && !empty_o;
  assign free_exact = {free_q, 1'b1} & ~{1'b0, free_q};

  // Ranks in thermometer code. Bit k of below[i] is set when more than k of
  // the sources under i offer a record. Each step is one gate, where a binary
  // count would ripple through an adder for every source. The total is
  // counted apart, so that the chain does not also drive the overflow count.
  always_comb begin
    below[0] = '0;
    for (int i = 1; i < NUM_SOURCES; i++) begin
      below[i] = valid_i[i-1] ? {below[i-1][DEPTH-2:0], 1'b1} : below[i-1];
    end
    for (int i = 0; i < NUM_SOURCES; i++) begin
      rank_exact[i] = {below[i][DEPTH-2:0], 1'b1} & ~below[i];
    end
  end

  always_comb begin
    for (int k = 0; k <= COUNT_MAX; k++) begin
      offered[k] = $countones(valid_i) > k;
    end
  end

  assign offered_exact = {offered[NUM_SOURCES-1:0], 1'b1} & ~{1'b0, offered[NUM_SOURCES-1:0]};
  assign accepted = offered[DEPTH-1:0] & free_q;
  assign accepted_exact = {accepted, 1'b1} & ~{1'b0, accepted};

  // Write pointer and free entries, shifted by the accepted count. Every OR
  // here and below is a reduction of a vector of terms, because synthesis
  // keeps an OR built up term by term as a chain.
  always_comb begin
    logic [DEPTH:0] moved;
    logic [DEPTH:0] kept;

    for (int k = 0; k < DEPTH; k++) begin
      for (int a = 0; a <= DEPTH; a++) begin
        moved[a] = write_ptr_q[(k+DEPTH-a%DEPTH)%DEPTH];
        kept[a]  = k + a < DEPTH && free_q[(k+a)%DEPTH];
      end
      write_ptr_d[k] = |(accepted_exact & moved);
      free_after[k]  = |(accepted_exact & kept);
    end
  end

  assign free_d = do_pop ? {free_after[DEPTH-2:0], 1'b1} : free_after;
  assign read_ptr_d = read_ptr_q + PTR_W'(do_pop);

  // Entry selects. Each entry takes the record whose rank equals the entry's
  // distance from the write pointer, while it is free. The distance and the
  // free entries come from flops and only steer the selects.
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      for (int d = 0; d < DEPTH; d++) begin
        at_distance[e][d] = write_ptr_q[(e+DEPTH-d)%DEPTH];
      end
      entry_free[e] = |(at_distance[e] & free_q);
      for (int i = 0; i < NUM_SOURCES; i++) begin
        entry_select[e][i] = valid_i[i] && entry_free[e] && |(at_distance[e] & rank_exact[i]);
      end
    end
  end

  always_comb begin
    logic [NUM_SOURCES-1:0] column;

    for (int b = 0; b < $bits(err_event_t); b++) begin
      for (int i = 0; i < NUM_SOURCES; i++) begin
        column[i] = record_i[i][b];
      end
      for (int e = 0; e < DEPTH; e++) begin
        entry_record[e][b] = |(entry_select[e] & column);
      end
    end
  end

  // Record storage, not reset, because a record is read only while the log
  // holds it. Every free entry is written, with zero where no record goes to
  // it, so the write enables come from flops.
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (entry_free[e]) begin
        entry_q[e] <= entry_record[e];
      end
    end
  end

  always_comb begin
    head_o = '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (read_ptr_q == PTR_W'(e)) begin
        head_o = entry_q[e];
      end
    end
  end

  always_comb begin
    level_o = '0;
    for (int f = 0; f <= DEPTH; f++) begin
      level_o = level_o | ({LEVEL_W{free_exact[f]}} & LEVEL_W'(DEPTH - f));
    end
  end

  // Overflow count. The losses and the sums of the low bits are prepared from
  // the flops for every offered count, which then picks one of them. The low
  // bits hold one cycle's losses, and their carry goes into a flop and is
  // added to the high bits in the next cycle, so the count reads as
  // {overflow_high, overflow_low_q}. Saturation is decided from the flops
  // alone, and the clear arrives late, so it only picks this cycle's losses.
  assign lost_o = |(free_exact & offered[DEPTH:0]);

  always_comb begin
    for (int o = 0; o <= NUM_SOURCES; o++) begin
      lost_if[o] = '0;
      for (int f = 0; f < o && f <= DEPTH; f++) begin
        lost_if[o] = lost_if[o] | ({LOW_W{free_exact[f]}} & LOW_W'(o - f));
      end
      low_sum_if[o] = {1'b0, overflow_low_q} + {1'b0, lost_if[o]};
    end
  end

  always_comb begin
    logic [NUM_SOURCES:0] bits;

    for (int b = 0; b < LOW_W; b++) begin
      for (int o = 0; o <= NUM_SOURCES; o++) begin
        bits[o] = lost_if[o][b];
      end
      lost_count[b] = |(offered_exact & bits);
    end
    for (int b = 0; b <= LOW_W; b++) begin
      for (int o = 0; o <= NUM_SOURCES; o++) begin
        bits[o] = low_sum_if[o][b];
      end
      low_sum[b] = |(offered_exact & bits);
    end
  end

  assign overflow_high = overflow_high_q + HIGH_W'(overflow_carry_q);
  assign overflow_high_full = overflow_carry_q ? overflow_high_q == HIGH_W'('1) - 1'b1 :
      overflow_high_q == HIGH_W'('1);

  always_comb begin
    overflow_d = {overflow_high, low_sum[LOW_W-1:0]};
    overflow_carry_d = low_sum[LOW_W];
    if (low_sum[LOW_W] && overflow_high_full) begin
      overflow_d = '1;
      overflow_carry_d = 1'b0;
    end
    if (clear_overflow_i) begin
      overflow_d = OVERFLOW_W'(lost_count);
      overflow_carry_d = 1'b0;
    end
  end

  assign overflow_o = {overflow_high, overflow_low_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
      write_ptr_q <= DEPTH'(1);
      free_q <= '1;
      {overflow_high_q, overflow_low_q} <= '0;
      overflow_carry_q <= 1'b0;
    end else begin
      read_ptr_q <= read_ptr_d;
      write_ptr_q <= write_ptr_d;
      free_q <= free_d;
      {overflow_high_q, overflow_low_q} <= overflow_d;
      overflow_carry_q <= overflow_carry_d;
    end
  end

  // Binary counts for the checks
`ifndef SYNTHESIS
  int unsigned free_count;
  int unsigned offered_count;
  int unsigned accepted_count;
  int unsigned lost_total;
  logic [NUM_SOURCES-1:0] accept;
  logic [LEVEL_W-1:0] level_expected;
  logic [OVERFLOW_W-1:0] overflow_expected;

  always_comb begin
    free_count = DEPTH - int'(level_o);
    offered_count = 0;
    for (int i = 0; i < NUM_SOURCES; i++) begin
      accept[i] = valid_i[i] && offered_count < free_count;
      offered_count += int'(valid_i[i]);
    end
    accepted_count = (offered_count < free_count) ? offered_count : free_count;
    lost_total = offered_count - accepted_count;
    level_expected = level_o + LEVEL_W'(accepted_count) - LEVEL_W'(do_pop);
    if (clear_overflow_i) begin
      overflow_expected = OVERFLOW_W'(lost_total);
    end else if (int'(overflow_o) + lost_total > int'(OVERFLOW_W'('1))) begin
      overflow_expected = '1;
    end else begin
      overflow_expected = overflow_o + OVERFLOW_W'(lost_total);
    end
  end
`endif

  `SPH_ASSERT(free_code_a, free_q == DEPTH'((64'd1 << free_count) - 1), clk_i, rst_ni)
  `SPH_ASSERT(offered_code_a, offered == (COUNT_MAX + 1)'((64'd1 << offered_count) - 1), clk_i,
              rst_ni)
  `SPH_ASSERT(accepted_code_a, accepted == DEPTH'((64'd1 << accepted_count) - 1), clk_i, rst_ni)
  `SPH_ASSERT(lost_count_a, int'(lost_count) == lost_total && lost_o == (lost_total != 0), clk_i,
              rst_ni)
  `SPH_ASSERT(write_ptr_one_a, $onehot(write_ptr_q), clk_i, rst_ni)
  `SPH_ASSERT(pointers_agree_a, write_ptr_q == DEPTH'(1) << PTR_W'(read_ptr_q + PTR_W'(level_o)),
              clk_i, rst_ni)
  `SPH_ASSERT(level_step_a, 1'b1 |=> level_o == $past(level_expected), clk_i, rst_ni)
  `SPH_ASSERT(overflow_step_a, 1'b1 |=> overflow_o == $past(overflow_expected), clk_i, rst_ni)

  // Every accepted record has exactly one entry, and no entry has two records
  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    `SPH_ASSERT_ONEHOT0(one_record_per_entry_a, entry_select[e], clk_i, rst_ni)
  end
  for (genvar i = 0; i < NUM_SOURCES; i++) begin : g_source
    logic [DEPTH-1:0] source_entries;

    always_comb begin
      for (int e = 0; e < DEPTH; e++) begin
        source_entries[e] = entry_select[e][i];
      end
    end

    `SPH_ASSERT(one_entry_per_record_a, $countones(source_entries) == int'(accept[i]), clk_i,
                rst_ni)
  end

  // Records are lost only after every earlier source's record was placed
  for (genvar i = 0; i < NUM_SOURCES; i++) begin : g_order
    `SPH_ASSERT(lost_after_placed_a, (valid_i[i] && !accept[i]) |-> (accept >> i) == '0, clk_i,
                rst_ni)
  end

  // The read pointer wraps by overflow, the checks build the codes in 64 bits,
  // and the low bits of the count must leave room for its high bits
  if (DEPTH < 2 || (1 << PTR_W) != DEPTH) begin : g_depth_check
    $error("sph_err_log depth must be a power of two");
  end
  if (COUNT_MAX > 63 || OVERFLOW_W <= LOW_W) begin : g_count_check
    $error("sph_err_log takes at most 63 sources and an overflow count wider than one cycle's");
  end

endmodule
