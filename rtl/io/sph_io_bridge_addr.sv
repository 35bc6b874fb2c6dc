// AW and AR holding registers of the I/O bridge. Each channel keeps one
// address, checked for support as it is accepted, and hands it to the
// bridge's entries in acceptance order, an AW ahead of an AR accepted in the
// same cycle.
module sph_io_bridge_addr
  import sph_cfg_pkg::*;
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,

    input  logic       [   IO_ID_W-1:0] s_axi_awid_i,
    input  logic       [AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic       [           7:0] s_axi_awlen_i,
    input  logic       [           2:0] s_axi_awsize_i,
    input  logic       [           1:0] s_axi_awburst_i,
    input  io_awuser_t                  s_axi_awuser_i,
    input  logic                        s_axi_awvalid_i,
    output logic                        s_axi_awready_o,
    input  logic       [   IO_ID_W-1:0] s_axi_arid_i,
    input  logic       [AXI_ADDR_W-1:0] s_axi_araddr_i,
    input  logic       [           7:0] s_axi_arlen_i,
    input  logic       [           2:0] s_axi_arsize_i,
    input  logic       [           1:0] s_axi_arburst_i,
    input  logic                        s_axi_arvalid_i,
    output logic                        s_axi_arready_o,

    input logic stash_enable_i,

    // Move into a free entry
    input  logic                           free_any_i,
    output logic                           alloc_o,
    output logic                           alloc_write_o,
    output logic       [      IO_ID_W-1:0] alloc_id_o,
    output logic       [LINE_OFFSET_W-1:0] alloc_offset_o,
    output logic       [              7:0] alloc_len_o,
    output logic       [              2:0] alloc_size_o,
    output logic                           alloc_refused_o,
    output line_addr_t                     alloc_line_o,
    output logic                           alloc_stash_o,
    output agent_t                         alloc_stash_target_o,
    output logic                           alloc_stash_error_o
);

  `include "sph_assert.svh"

  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int unsigned LINE_BYTES = 1 << LINE_OFFSET_W;
  localparam logic [2:0] MAX_SIZE = 3'($clog2(AXI_STRB_W));

  typedef logic [LINE_OFFSET_W-1:0] offset_t;

  typedef struct packed {
    logic [IO_ID_W-1:0]    id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    io_awuser_t            user;
  } access_t;

  typedef struct packed {
    logic [IO_ID_W-1:0]    id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
  } held_t;

  // Every byte from the start address to the end of the last beat must lie in
  // the start address's line
  function automatic logic access_supported(offset_t start, logic [7:0] len, logic [2:0] size,
                                            logic [1:0] burst);
    offset_t aligned;
    logic [15:0] span_end;
    aligned  = start & (offset_t'('1) << size);
    span_end = 16'(aligned) + ((16'(len) + 16'd1) << size);
    return size <= MAX_SIZE && (len == '0 || burst == BURST_INCR) && span_end <= 16'(LINE_BYTES);
  endfunction

  // A stash target must name an agent of the build
  function automatic logic target_in_range(logic [STASH_TARGET_W-1:0] target);
    return 32'(target) < NUM_AGENTS;
  endfunction

  access_t aw_in;
  access_t ar_in;
  logic aw_held_q, aw_held_d;
  logic ar_held_q, ar_held_d;
  held_t  aw_q;
  held_t  ar_q;
  logic   aw_refused_q;
  agent_t aw_target_q;
  logic   aw_stash_q;
  logic   aw_stash_error_q;
  logic   aw_supported;
  logic   aw_hint;
  logic   ar_refused_q;
  logic ar_first_q, ar_first_d;
  logic aw_take;
  logic ar_take;
  logic aw_kept;
  logic ar_kept;

  // The older address goes first
  assign aw_take = aw_held_q && free_any_i && !(ar_held_q && ar_first_q);
  assign ar_take = ar_held_q && free_any_i && !aw_take;

  assign s_axi_awready_o = link_up_i && (!aw_held_q || aw_take);
  assign s_axi_arready_o = link_up_i && (!ar_held_q || ar_take);

  assign aw_kept = aw_held_q && !aw_take;
  assign ar_kept = ar_held_q && !ar_take;

  always_comb begin
    aw_held_d  = aw_kept || (s_axi_awvalid_i && s_axi_awready_o);
    ar_held_d  = ar_kept || (s_axi_arvalid_i && s_axi_arready_o);
    ar_first_d = ar_first_q;
    if (ar_kept && !aw_kept) begin
      ar_first_d = 1'b1;
    end else if (!ar_kept) begin
      ar_first_d = 1'b0;
    end
  end

  // Stash hint, taken with the address. The enable is never looked at
  // again, and a refused write has no stash.
  assign aw_supported = access_supported(
      s_axi_awaddr_i[LINE_OFFSET_W-1:0], s_axi_awlen_i, s_axi_awsize_i, s_axi_awburst_i
  );
  assign aw_hint = s_axi_awuser_i.stash && stash_enable_i && aw_supported;

  // The support check is made as the address is accepted, so that its adder
  // stays out of the allocation paths
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      ar_held_q <= 1'b0;
      ar_first_q <= 1'b0;
      aw_refused_q <= 1'b0;
      ar_refused_q <= 1'b0;
      aw_stash_q <= 1'b0;
      aw_stash_error_q <= 1'b0;
    end else begin
      aw_held_q  <= aw_held_d;
      ar_held_q  <= ar_held_d;
      ar_first_q <= ar_first_d;
      if (s_axi_awvalid_i && s_axi_awready_o) begin
        aw_refused_q <= !aw_supported;
        aw_stash_q <= aw_hint && target_in_range(s_axi_awuser_i.target);
        aw_stash_error_q <= aw_hint && !target_in_range(s_axi_awuser_i.target);
      end
      if (s_axi_arvalid_i && s_axi_arready_o) begin
        ar_refused_q <= !access_supported(s_axi_araddr_i[LINE_OFFSET_W-1:0], s_axi_arlen_i,
                                          s_axi_arsize_i, s_axi_arburst_i);
      end
    end
  end

  assign aw_in = '{
          id: s_axi_awid_i,
          addr: s_axi_awaddr_i,
          len: s_axi_awlen_i,
          size: s_axi_awsize_i,
          burst: s_axi_awburst_i,
          user: s_axi_awuser_i
      };
  assign ar_in = '{
          id: s_axi_arid_i,
          addr: s_axi_araddr_i,
          len: s_axi_arlen_i,
          size: s_axi_arsize_i,
          burst: s_axi_arburst_i,
          user: '0
      };

  always_ff @(posedge clk_i) begin
    if (s_axi_awvalid_i && s_axi_awready_o) begin
      aw_q <= '{id: aw_in.id, addr: aw_in.addr, len: aw_in.len, size: aw_in.size};
      aw_target_q <= agent_t'(aw_in.user.target);
    end
    if (s_axi_arvalid_i && s_axi_arready_o) begin
      ar_q <= '{id: ar_in.id, addr: ar_in.addr, len: ar_in.len, size: ar_in.size};
    end
  end

  // Address of the entry being allocated
  assign alloc_o = aw_take || ar_take;
  assign alloc_write_o = aw_take;
  assign alloc_id_o = aw_take ? aw_q.id : ar_q.id;
  assign alloc_offset_o = aw_take ? aw_q.addr[LINE_OFFSET_W-1:0] : ar_q.addr[LINE_OFFSET_W-1:0];
  assign alloc_len_o = aw_take ? aw_q.len : ar_q.len;
  assign alloc_size_o = aw_take ? aw_q.size : ar_q.size;
  assign alloc_refused_o = aw_take ? aw_refused_q : ar_refused_q;
  assign alloc_line_o =
      aw_take ? aw_q.addr[AXI_ADDR_W-1:LINE_OFFSET_W] : ar_q.addr[AXI_ADDR_W-1:LINE_OFFSET_W];

  assign alloc_stash_o = aw_take && aw_stash_q;
  assign alloc_stash_target_o = aw_target_q;
  assign alloc_stash_error_o = aw_take && aw_stash_error_q;

  `SPH_ASSERT_STABLE(aw_stable_a, s_axi_awvalid_i, s_axi_awready_o, aw_in, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(ar_stable_a, s_axi_arvalid_i, s_axi_arready_o, ar_in, clk_i, rst_ni)
  `SPH_ASSERT(no_ready_before_link_a, !link_up_i |-> !(s_axi_awready_o || s_axi_arready_o), clk_i,
              rst_ni)
  `SPH_ASSERT(one_take_a, !(aw_take && ar_take), clk_i, rst_ni)
  `SPH_ASSERT(aw_user_known_a,
              (s_axi_awvalid_i && s_axi_awready_o) |-> !$isunknown(s_axi_awuser_i), clk_i, rst_ni)

endmodule
