// Line slots of the trackers. Each tracker owns two 256-bit rows of a
// one-read one-write array. Link writes (snoop and flush data) always win the
// write port, and memory beats wait for it. The read port serves whole-line
// reads for the response router and the memory master in turn, one beat per
// cycle, with each beat out one cycle after its row is read.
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

    // Memory writes, where a beat with drop set is taken without a write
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

  logic wr_en;
  row_t wr_row;
  data_t wr_data;

  logic rd_en;
  row_t rd_row;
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

  // Write port. A link packet into a locked slot is dropped whole, with beat 1
  // following the choice made for beat 0.
  assign link_skip = link_wr_beat_i ? link_skip_q : slot_locked_i[link_wr_slot_i];
  assign link_wr = link_wr_valid_i && !link_skip;
  assign mem_wr_ready_o = !link_wr;

  always_comb begin
    if (link_wr) begin
      wr_en   = 1'b1;
      wr_row  = {link_wr_slot_i, link_wr_beat_i};
      wr_data = link_wr_data_i;
    end else begin
      wr_en   = mem_wr_valid_i && !mem_wr_drop_i;
      wr_row  = {mem_wr_slot_i, mem_wr_beat_i};
      wr_data = mem_wr_data_i;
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
      out_mw_q <= second_q ? second_mw_q : mw_grant;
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
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_row),
      .wr_data_i(wr_data),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_row),
      .rd_data_o(rd_data)
  );

  // Read data
  assign fill_data_valid_o = out_valid_q && !out_mw_q;
  assign fill_data_beat_o = out_beat_q;
  assign fill_data_o = rd_data;
  assign mw_data_valid_o = out_valid_q && out_mw_q;
  assign mw_data_beat_o = out_beat_q;
  assign mw_data_o = rd_data;

  // Assertions
  `SPH_ASSERT_STABLE(mw_rd_stable_a, mw_rd_valid_i, mw_rd_ready_o, mw_rd_slot_i, clk_i, rst_ni)
  `SPH_ASSERT(mem_wr_stable_a,
              (mem_wr_valid_i && !mem_wr_ready_o && !mem_wr_drop_i) |=> (mem_wr_valid_i && $stable
              ({mem_wr_slot_i, mem_wr_beat_i, mem_wr_data_i})), clk_i, rst_ni)
  `SPH_ASSERT(link_beats_paired_a,
              (link_wr_valid_i && !link_wr_beat_i) |=> (link_wr_valid_i && link_wr_beat_i && $stable
              (link_wr_slot_i)), clk_i, rst_ni)
  `SPH_ASSERT(read_grant_onehot_a, !(fill_grant && mw_grant), clk_i, rst_ni)
  `SPH_ASSERT(no_read_write_collision_a, !(wr_en && rd_en && wr_row == rd_row), clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(link_wr_valid_known_a, link_wr_valid_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(mem_wr_valid_known_a, mem_wr_valid_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(fill_rd_valid_known_a, fill_rd_valid_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(mw_rd_valid_known_a, mw_rd_valid_i, clk_i, rst_ni)

endmodule
