// Modify stage on the copy path from a tracker's data slot into the
// write-back buffer. It passes the buffer's slot reads through, merges an I/O
// write's bytes from the bridge as the beats come back, and runs every beat
// through the atomic ALU with the tracker's row of the operand array. Every
// copy, whatever its kind, gets the same four extra cycles.
module sph_mem_modify
  import sph_cfg_pkg::*;
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Operand array write at allocation
    input logic         alloc_valid_i,
    input tracker_t     alloc_tracker_i,
    input home_op_e     alloc_op_i,
    input atomic_args_t alloc_args_i,

    // Slot reads of the write-back buffer's copies
    input  logic                                         copy_rd_valid_i,
    output logic                                         copy_rd_ready_o,
    input  tracker_t                                     copy_rd_slot_i,
    input  line_modify_e                                 copy_rd_modify_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the low bits of txn name a bridge transaction
    input  txn_t                                         copy_rd_txn_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         [AXI_STRB_W*BEATS_PER_LINE-1:0] copy_rd_strobe_i,

    output logic                   copy_data_valid_o,
    output logic                   copy_data_beat_o,
    output data_t                  copy_data_o,
    output logic  [AXI_STRB_W-1:0] copy_strobe_o,

    // Data buffer, memory master read port
    output logic     dbuf_rd_valid_o,
    input  logic     dbuf_rd_ready_i,
    output tracker_t dbuf_rd_slot_o,
    input  logic     dbuf_rd_data_valid_i,
    input  logic     dbuf_rd_data_beat_i,
    input  data_t    dbuf_rd_data_i,

    // Written bytes of an I/O write, read from the bridge
    output logic     [IO_TXN_W-1:0] io_line_txn_o,
    input  io_line_t                io_line_i
);

  `include "sph_assert.svh"

  typedef logic [AXI_STRB_W-1:0] strobe_t;

  logic rd_take;
  logic args_read;
  logic args_write;
  atomic_args_t args;

  // Copy in flight
  line_modify_e modify_q;
  logic [IO_TXN_W-1:0] txn_q;
  logic [AXI_STRB_W*BEATS_PER_LINE-1:0] strobe_q;
  logic [1:0] beats_due_q;

  strobe_t copy_strobe;
  strobe_t io_strobe;
  data_t io_data;
  data_t merged_data;
  strobe_t merged_strobe;

  // Slot reads pass straight through
  assign dbuf_rd_valid_o = copy_rd_valid_i;
  assign copy_rd_ready_o = dbuf_rd_ready_i;
  assign dbuf_rd_slot_o = copy_rd_slot_i;
  assign rd_take = copy_rd_valid_i && dbuf_rd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      modify_q <= MODIFY_NONE;
      txn_q <= '0;
      beats_due_q <= '0;
    end else begin
      if (rd_take) begin
        modify_q <= copy_rd_modify_i;
        txn_q <= copy_rd_txn_i[IO_TXN_W-1:0];
        beats_due_q <= 2'(BEATS_PER_LINE);
      end else if (dbuf_rd_data_valid_i) begin
        beats_due_q <= beats_due_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_take) begin
      strobe_q <= copy_rd_strobe_i;
    end
  end

  // Operand array. The row is read when an atomic copy starts and stays on
  // the output for both beats, since the next read waits for the next copy.
  assign args_write = alloc_valid_i && (alloc_op_i == HOP_ATOMIC);
  assign args_read  = rd_take && (copy_rd_modify_i == MODIFY_ATOMIC);

  sph_ram_1r1w #(
      .WIDTH($bits(atomic_args_t)),
      .DEPTH(NUM_TRACKERS)
  ) u_operand_ram (
      .clk_i    (clk_i),
      .wr_en_i  (args_write),
      .wr_addr_i(alloc_tracker_i),
      .wr_data_i(alloc_args_i),
      .rd_en_i  (args_read),
      .rd_addr_i(copy_rd_slot_i),
      .rd_data_o(args)
  );

  // I/O merge. The bridge holds the bytes until the write's response, so
  // they are stable for the whole copy.
  assign io_line_txn_o = txn_q;
  assign copy_strobe = strobe_q[dbuf_rd_data_beat_i*AXI_STRB_W+:AXI_STRB_W];
  assign io_strobe = io_line_i.strobe[dbuf_rd_data_beat_i*AXI_STRB_W+:AXI_STRB_W];
  assign io_data = io_line_i.data[dbuf_rd_data_beat_i];

  always_comb begin
    merged_data   = dbuf_rd_data_i;
    merged_strobe = copy_strobe;
    if (modify_q == MODIFY_IO) begin
      for (int b = 0; b < AXI_STRB_W; b++) begin
        if (io_strobe[b]) begin
          merged_data[b*8+:8] = io_data[b*8+:8];
        end
      end
      merged_strobe = copy_strobe | io_strobe;
    end
  end

  sph_atomic_alu #(
      .SIDE_W(AXI_STRB_W)
  ) u_alu (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(dbuf_rd_data_valid_i),
      .apply_i(modify_q == MODIFY_ATOMIC),
      .beat_i (dbuf_rd_data_beat_i),
      .args_i (args),
      .data_i (merged_data),
      .side_i (merged_strobe),
      .valid_o(copy_data_valid_o),
      .beat_o (copy_data_beat_o),
      .data_o (copy_data_o),
      .side_o (copy_strobe_o)
  );

  // Assertions
  `SPH_ASSERT(one_copy_a, rd_take |-> (beats_due_q == '0), clk_i, rst_ni)
  `SPH_ASSERT(beat_expected_a, dbuf_rd_data_valid_i |-> (beats_due_q != '0), clk_i, rst_ni)
  `SPH_ASSERT(operand_rw_apart_a, !(args_write && args_read && alloc_tracker_i == copy_rd_slot_i),
              clk_i, rst_ni)
  `SPH_ASSERT(modify_known_a,
              copy_rd_valid_i |-> copy_rd_modify_i inside {MODIFY_NONE, MODIFY_ATOMIC, MODIFY_IO},
              clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(alloc_valid_known_a, alloc_valid_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(copy_rd_valid_known_a, copy_rd_valid_i, clk_i, rst_ni)

endmodule
