// Error log FIFO that takes several records per cycle
//
// Every source may offer a record in the same cycle and none can be held
// back, so the records of a cycle are ranked in source order and written to
// consecutive free entries. Records that find no free entry are reported in
// lost_o for the overflow count. A pop removes the head that software saw, and
// records of the same cycle do not use the entry it frees, which keeps the pop
// out of the paths into the overflow count.
module sph_err_log
  import sph_cfg_pkg::*;
  import sph_pkg::*;
#(
    parameter  int unsigned NUM_SOURCES  = 6,
    parameter  int unsigned DEPTH        = 8,
    localparam int unsigned LEVEL_W      = $clog2(DEPTH + 1),
    localparam int unsigned SOURCE_CNT_W = $clog2(NUM_SOURCES + 1)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic       [ NUM_SOURCES-1:0] valid_i,
    input  err_event_t [ NUM_SOURCES-1:0] record_i,
    input  logic                          pop_i,
    output logic                          empty_o,
    output err_event_t                    head_o,
    output logic       [     LEVEL_W-1:0] level_o,
    output logic       [SOURCE_CNT_W-1:0] lost_o
);

  `include "sph_assert.svh"

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = (LEVEL_W > SOURCE_CNT_W) ? LEVEL_W : SOURCE_CNT_W;

  err_event_t entry_q[DEPTH];
  logic [PTR_W-1:0] read_ptr_q, read_ptr_d;
  logic [PTR_W-1:0] write_ptr_q, write_ptr_d;
  logic [LEVEL_W-1:0] level_q, level_d;

  logic do_pop;
  logic [LEVEL_W-1:0] free_entries;
  logic [SOURCE_CNT_W-1:0] rank[NUM_SOURCES];
  logic [NUM_SOURCES-1:0] accept;
  logic [PTR_W-1:0] distance[DEPTH];
  logic [DEPTH-1:0] entry_free;
  logic [NUM_SOURCES-1:0] entry_select[DEPTH];
  err_event_t entry_record[DEPTH];
  logic [SOURCE_CNT_W-1:0] accepted;
  logic [SOURCE_CNT_W-1:0] offered;

  assign empty_o = level_q == '0;
  assign do_pop = pop_i && !empty_o;
  assign free_entries = LEVEL_W'(DEPTH) - level_q;

  // Rank of each record among this cycle's records
  always_comb begin
    rank[0] = '0;
    for (int i = 1; i < NUM_SOURCES; i++) begin
      rank[i] = rank[i-1] + SOURCE_CNT_W'(valid_i[i-1]);
    end
  end

  always_comb begin
    offered = '0;
    for (int i = 0; i < NUM_SOURCES; i++) begin
      accept[i] = valid_i[i] && LEVEL_W'(rank[i]) < free_entries;
      offered   = offered + SOURCE_CNT_W'(valid_i[i]);
    end
  end

  // Losses from the counts alone, a shorter path than through the ranks
  assign lost_o = (COUNT_W'(offered) > COUNT_W'(free_entries)) ?
      SOURCE_CNT_W'(COUNT_W'(offered) - COUNT_W'(free_entries)) : '0;
  assign accepted = offered - lost_o;

  // Pointers and level
  assign read_ptr_d = read_ptr_q + PTR_W'(do_pop);
  assign write_ptr_d = write_ptr_q + PTR_W'(accepted);
  assign level_d = level_q + LEVEL_W'(accepted) - LEVEL_W'(do_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      level_q <= '0;
    end else begin
      read_ptr_q <= read_ptr_d;
      write_ptr_q <= write_ptr_d;
      level_q <= level_d;
    end
  end

  // Entry selects. Each entry compares the ranks with its own distance from
  // the write pointer, which comes from flops, rather than adding every rank
  // to the pointer. That keeps the adders out of the write enables, which fan
  // out to every bit of a record.
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      distance[e]   = PTR_W'(e) - write_ptr_q;
      entry_free[e] = LEVEL_W'(distance[e]) < free_entries;
      for (int i = 0; i < NUM_SOURCES; i++) begin
        entry_select[e][i] = valid_i[i] && entry_free[e] &&
            COUNT_W'(rank[i]) == COUNT_W'(distance[e]);
      end
    end
  end

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      entry_record[e] = '0;
      for (int i = 0; i < NUM_SOURCES; i++) begin
        entry_record[e] = entry_record[e] | (entry_select[e][i] ? record_i[i] : '0);
      end
    end
  end

  // Record storage, not reset, because a record is read only while the log holds it
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (entry_select[e] != '0) begin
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

  assign level_o = level_q;

  `SPH_ASSERT(accepted_by_rank_a, $countones(accept) == int'(accepted), clk_i, rst_ni)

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
  `SPH_ASSERT(level_in_range_a, level_q <= LEVEL_W'(DEPTH), clk_i, rst_ni)
  `SPH_ASSERT(pointers_agree_a, write_ptr_q == read_ptr_q + PTR_W'(level_q), clk_i, rst_ni)
  `SPH_ASSERT(loss_only_when_full_a,
              lost_o != '0 |-> level_q + LEVEL_W'(accepted) == LEVEL_W'(DEPTH), clk_i, rst_ni)

  // Records are lost only after every earlier source's record was placed
  for (genvar i = 0; i < NUM_SOURCES; i++) begin : g_order
    `SPH_ASSERT(lost_after_placed_a, (valid_i[i] && !accept[i]) |-> (accept >> i) == '0, clk_i,
                rst_ni)
  end

  // The pointers wrap by overflow
  if ((1 << PTR_W) != DEPTH) begin : g_depth_check
    $error("sph_err_log depth must be a power of two");
  end

endmodule
