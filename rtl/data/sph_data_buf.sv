// Line slots of the trackers. Each tracker owns two 256-bit rows, one per beat.
// Link writes (snoop and flush data) and memory beats each have their own
// one-read one-write array, so neither ever waits for the other, and a flag per
// row says which array wrote it last. The read port serves whole-line reads for
// the response router and the memory master in turn, one beat per cycle, with
// each beat out one cycle after its row is read.
module sph_data_buf
  import sph_cfg_pkg::*;
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Link writes, and slots whose fill is settled
    input logic                        link_wr_valid_i,
    input tracker_t                    link_wr_slot_i,
    input logic                        link_wr_beat_i,
    input data_t                       link_wr_data_i,
    input logic     [NUM_TRACKERS-1:0] slot_locked_i,

    // Memory writes, always taken. A beat with drop set is not written.
    input  logic     mem_wr_valid_i,
    input  logic     mem_wr_drop_i,
    output logic     mem_wr_ready_o,
    input  tracker_t mem_wr_slot_i,
    input  logic     mem_wr_beat_i,
    input  data_t    mem_wr_data_i,

    // Line reads for fills
    input  logic     fill_rd_valid_i,
    output logic     fill_rd_ready_o,
    input  tracker_t fill_rd_slot_i,
    output logic     fill_data_valid_o,
    output logic     fill_data_beat_o,
    output data_t    fill_data_o,

    // Line reads for tracker-sourced memory writes
    input  logic     mw_rd_valid_i,
    output logic     mw_rd_ready_o,
    input  tracker_t mw_rd_slot_i,
    output logic     mw_data_valid_o,
    output logic     mw_data_beat_o,
    output data_t    mw_data_o
);

  `include "sph_assert.svh"

  localparam int unsigned ROWS = NUM_TRACKERS * BEATS_PER_LINE;
  localparam int unsigned ROW_W = $clog2(ROWS);

  typedef logic [ROW_W-1:0] row_t;

  logic link_skip;
  logic link_skip_q;
  logic link_wr;

  logic link_en;
  row_t link_row;
  logic mem_en;
  row_t mem_row;
  logic [ROWS-1:0] from_link_q;
  logic from_link_read_q;

  logic rd_en;
  row_t rd_row;
  data_t link_rd_data;
  data_t mem_rd_data;
  data_t rd_data;

  // Second beat of a line read in progress
  logic second_q;
  logic second_mw_q;
  tracker_t second_slot_q;

  // Beat read in the last cycle
  logic out_valid_q;
  logic out_mw_q;
  logic out_beat_q;

  logic fill_prio_q;
  logic fill_grant;
  logic mw_grant;

  // Write ports. A link packet into a locked slot is dropped whole, with beat 1
  // following the choice made for beat 0.
  assign link_skip = link_wr_beat_i ? link_skip_q : slot_locked_i[link_wr_slot_i];
  assign link_wr = link_wr_valid_i && !link_skip;
  assign link_en = link_wr;
  assign link_row = {link_wr_slot_i, link_wr_beat_i};
  assign mem_en = mem_wr_valid_i && !mem_wr_drop_i;
  assign mem_row = {mem_wr_slot_i, mem_wr_beat_i};
  assign mem_wr_ready_o = 1'b1;

  // Last writer of each row. Link data wins a tie, as it is the newer data.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      from_link_q <= '0;
    end else begin
      if (mem_en) begin
        from_link_q[mem_row] <= 1'b0;
      end
      if (link_en) begin
        from_link_q[link_row] <= 1'b1;
      end
    end
  end

  // Read port arbitration, alternating when both wait
  always_comb begin
    fill_grant = 1'b0;
    mw_grant   = 1'b0;
    if (!second_q) begin
      if (fill_rd_valid_i && (!mw_rd_valid_i || fill_prio_q)) begin
        fill_grant = 1'b1;
      end else if (mw_rd_valid_i) begin
        mw_grant = 1'b1;
      end
    end
  end

  // Fill ready does not wait for the fill's own valid, so that the router's
  // start logic stays off the path from its valid
  assign fill_rd_ready_o = !second_q && (!mw_rd_valid_i || fill_prio_q);
  assign mw_rd_ready_o   = mw_grant;

  always_comb begin
    rd_en = 1'b1;
    if (second_q) begin
      rd_row = {second_slot_q, 1'b1};
    end else if (fill_grant) begin
      rd_row = {fill_rd_slot_i, 1'b0};
    end else begin
      rd_row = {mw_rd_slot_i, 1'b0};
      rd_en  = mw_grant;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
      second_mw_q <= 1'b0;
      second_slot_q <= '0;
      out_valid_q <= 1'b0;
      out_mw_q <= 1'b0;
      out_beat_q <= 1'b0;
      fill_prio_q <= 1'b1;
      link_skip_q <= 1'b0;
      from_link_read_q <= 1'b0;
    end else begin
      if (link_wr_valid_i && !link_wr_beat_i) begin
        link_skip_q <= link_skip;
      end
      second_q <= fill_grant || mw_grant;
      if (fill_grant || mw_grant) begin
        second_mw_q   <= mw_grant;
        second_slot_q <= fill_grant ? fill_rd_slot_i : mw_rd_slot_i;
      end
      out_valid_q <= rd_en;
      if (rd_en) begin
        from_link_read_q <= from_link_q[rd_row];
      end
      out_mw_q   <= second_q ? second_mw_q : mw_grant;
      out_beat_q <= second_q;
      if (fill_grant) begin
        fill_prio_q <= 1'b0;
      end else if (mw_grant) begin
        fill_prio_q <= 1'b1;
      end
    end
  end

  sph_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(ROWS)
  ) u_link_ram (
      .clk_i    (clk_i),
      .wr_en_i  (link_en),
      .wr_addr_i(link_row),
      .wr_data_i(link_wr_data_i),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_row),
      .rd_data_o(link_rd_data)
  );

  sph_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(ROWS)
  ) u_mem_ram (
      .clk_i    (clk_i),
      .wr_en_i  (mem_en),
      .wr_addr_i(mem_row),
      .wr_data_i(mem_wr_data_i),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_row),
      .rd_data_o(mem_rd_data)
  );

  assign rd_data = from_link_read_q ? link_rd_data : mem_rd_data;

  // Read data
  assign fill_data_valid_o = out_valid_q && !out_mw_q;
  assign fill_data_beat_o = out_beat_q;
  assign fill_data_o = rd_data;
  assign mw_data_valid_o = out_valid_q && out_mw_q;
  assign mw_data_beat_o = out_beat_q;
  assign mw_data_o = rd_data;

  // Assertions
  `SPH_ASSERT_STABLE(mw_rd_stable_a, mw_rd_valid_i, mw_rd_ready_o, mw_rd_slot_i, clk_i, rst_ni)
  `SPH_ASSERT(link_beats_paired_a,
              (link_wr_valid_i && !link_wr_beat_i) |=> (link_wr_valid_i && link_wr_beat_i && $stable
              (link_wr_slot_i)), clk_i, rst_ni)
  `SPH_ASSERT(read_grant_onehot_a, !(fill_grant && mw_grant), clk_i, rst_ni)
  `SPH_ASSERT(no_read_write_collision_a,
              !(rd_en && ((link_en && link_row == rd_row) || (mem_en && mem_row == rd_row))),
              clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(link_wr_valid_known_a, link_wr_valid_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(mem_wr_valid_known_a, mem_wr_valid_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(fill_rd_valid_known_a, fill_rd_valid_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(mw_rd_valid_known_a, mw_rd_valid_i, clk_i, rst_ni)

endmodule
