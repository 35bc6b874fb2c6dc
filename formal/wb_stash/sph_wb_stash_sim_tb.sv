// Random traffic on the write-back stash proof top, so the same properties
// run as concurrent assertions in the simulator. The proof top drops every
// request that the rules of its ports forbid, so the inputs here are free.
module sph_wb_stash_sim_tb;
  import sph_cfg_pkg::*;
  import sph_pkg::*;

  localparam int unsigned CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic alloc_valid;
  logic alloc_line;
  logic data_valid;
  wb_t  data_entry;
  logic stray_valid;
  logic stray_beat;
  logic mw_new;
  logic mw_stash;
  logic mw_line;
  logic rsv_new;
  logic rsv_line;
  logic cancel_valid;
  wb_t  cancel_entry;
  logic copy_rd_ready;
  logic copy_beat_valid;
  logic awready;
  logic wready;
  logic bvalid;
  wb_t  bid;
  logic fill_rd_valid;
  wb_t  fill_rd_entry;
  logic stash_end_valid;
  wb_t  stash_end_entry;

  always #5 clk = ~clk;

  sph_wb_stash_formal u_harness (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .alloc_valid_i    (alloc_valid),
      .alloc_line_i     (alloc_line),
      .data_valid_i     (data_valid),
      .data_entry_i     (data_entry),
      .stray_valid_i    (stray_valid),
      .stray_beat_i     (stray_beat),
      .mw_new_i         (mw_new),
      .mw_stash_i       (mw_stash),
      .mw_line_i        (mw_line),
      .rsv_new_i        (rsv_new),
      .rsv_line_i       (rsv_line),
      .cancel_valid_i   (cancel_valid),
      .cancel_entry_i   (cancel_entry),
      .copy_rd_ready_i  (copy_rd_ready),
      .copy_beat_valid_i(copy_beat_valid),
      .awready_i        (awready),
      .wready_i         (wready),
      .bvalid_i         (bvalid),
      .bid_i            (bid),
      .fill_rd_valid_i  (fill_rd_valid),
      .fill_rd_entry_i  (fill_rd_entry),
      .stash_end_valid_i(stash_end_valid),
      .stash_end_entry_i(stash_end_entry)
  );

  // Events seen, so that a quiet run cannot pass
  int unsigned stash_copies = 0;
  int unsigned fills = 0;
  int unsigned declines = 0;
  int unsigned b_before_end = 0;
  int unsigned end_before_b = 0;
  int unsigned second_beats = 0;
  int unsigned complete_cancels = 0;
  int unsigned issued_cancels = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.mw_take && u_harness.mw_stash_q) stash_copies++;
      if (u_harness.fill_end_valid) fills++;
      if (u_harness.stash_end_valid) declines++;
      if (u_harness.stray_valid && (u_harness.u_wb.complete_q[data_entry] ||
                                    u_harness.u_wb.issued_q[data_entry])) begin
        second_beats++;
      end
      if (u_harness.cancel_valid && u_harness.u_wb.complete_q[cancel_entry]) complete_cancels++;
      if (u_harness.cancel_valid && u_harness.u_wb.issued_q[cancel_entry]) issued_cancels++;
      for (int e = 0; e < WB_ENTRIES; e++) begin
        if (u_harness.end_now[e] && u_harness.b_seen_q[e]) b_before_end++;
        if (u_harness.end_now[e] && !u_harness.b_seen_q[e] && !u_harness.b_now[e]) end_before_b++;
      end
    end
  end

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  int unsigned load_pct = 60;

  task automatic drive(int cycle);
    alloc_valid = chance(load_pct / 2);
    alloc_line = chance(50);
    data_valid = chance(load_pct);
    data_entry = wb_t'($urandom_range(WB_ENTRIES - 1));
    stray_valid = chance(load_pct / 4);
    stray_beat = chance(50);
    mw_new = chance(load_pct / 2);
    mw_stash = chance(60);
    mw_line = chance(50);
    rsv_new = chance(load_pct / 4);
    rsv_line = chance(50);
    cancel_valid = chance(10);
    cancel_entry = wb_t'($urandom_range(WB_ENTRIES - 1));
    copy_rd_ready = chance(70);
    copy_beat_valid = chance(70);
    awready = chance(70);
    wready = chance(70);
    bvalid = chance(load_pct / 2);
    bid = wb_t'($urandom_range(WB_ENTRIES - 1));
    fill_rd_valid = chance(load_pct / 4);
    fill_rd_entry = wb_t'($urandom_range(WB_ENTRIES - 1));
    stash_end_valid = chance(load_pct / 4);
    stash_end_entry = wb_t'($urandom_range(WB_ENTRIES - 1));
  endtask

  task automatic quiet_inputs();
    alloc_valid = 1'b0;
    alloc_line = 1'b0;
    data_valid = 1'b0;
    data_entry = '0;
    stray_valid = 1'b0;
    stray_beat = 1'b0;
    mw_new = 1'b0;
    mw_stash = 1'b0;
    mw_line = 1'b0;
    rsv_new = 1'b0;
    rsv_line = 1'b0;
    cancel_valid = 1'b0;
    cancel_entry = '0;
    copy_rd_ready = 1'b0;
    copy_beat_valid = 1'b0;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    fill_rd_valid = 1'b0;
    fill_rd_entry = '0;
    stash_end_valid = 1'b0;
    stash_end_entry = '0;
  endtask

  task automatic lighten();
    load_pct = 30;
  endtask

  task automatic report();
    $display(
        "wb stash sim: %0d cycles, %0d stashed copies, %0d fills, %0d declines, %0d stashes ended after their B and %0d before, %0d beats into entries with their data in, %0d cancels of entries waiting for AW and %0d on AXI",
        CYCLES, stash_copies, fills, declines, b_before_end, end_before_b, second_beats,
        complete_cancels, issued_cancels);
  endtask

  function automatic logic events_seen();
    return stash_copies > 0 && fills > 0 && declines > 0 && b_before_end > 0 && end_before_b > 0 &&
        second_beats > 0 && complete_cancels > 0 && issued_cancels > 0;
  endfunction

  `include "sph_formal_sim_run.svh"

endmodule
