// Top-level testbench of the home slice
module sph_tb_top;

  import sph_pkg::*;
  import sph_tb_pkg::*;
  import sph_tb_agent_pkg::*;

  localparam int unsigned NUM_PORTS = sph_cfg_pkg::NUM_AGENTS;
  localparam int unsigned STRIDE = 1 << sph_cfg_pkg::SLICE_BITS;
  // Park entries as the specification gives them, so that a package with
  // another size fails the park tests
  localparam int unsigned PARK_SIZE = sph_cfg_pkg::BUILD_ID == 0 ? 96 : 24;

  // Clock and reset
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  logic   junk = 1'b0;
  slice_t slice_id = '0;
  longint cycle = 0;
  longint watchdog_limit = 200000;

  always #5 clk = ~clk;

  // Reset falls at time 0 so that asynchronous resets act before the first edge
  initial rst_n = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $fatal(1, "watchdog: test still running after %0d cycles", watchdog_limit);
    end
  end

  // Home links
  logic          link_up;
  logic          req_valid;
  req_flit_t     req_flit;
  logic          req_credit;
  logic          snp_valid;
  snp_flit_t     snp_flit;
  logic          snp_credit;
  logic          rsp_in_valid;
  rsp_in_flit_t  rsp_in_flit;
  logic          rsp_in_credit;
  logic          rsp_out_valid;
  rsp_out_flit_t rsp_out_flit;
  logic          rsp_out_credit;
  logic          dat_in_valid;
  dat_in_flit_t  dat_in_flit;
  logic          dat_in_credit;
  logic          dat_out_valid;
  dat_out_flit_t dat_out_flit;
  logic          dat_out_credit;

  // Memory port
  logic [AXI_ID_W-1:0]   awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0]            awlen;
  logic [2:0]            awsize;
  logic [1:0]            awburst;
  logic [3:0]            awcache;
  logic [2:0]            awprot;
  logic                  awvalid;
  logic                  awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  wvalid;
  logic                  wready;
  logic [AXI_ID_W-1:0]   bid;
  logic [1:0]            bresp;
  logic                  bvalid;
  logic                  bready;
  logic [AXI_ID_W-1:0]   arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0]            arlen;
  logic [2:0]            arsize;
  logic [1:0]            arburst;
  logic [3:0]            arcache;
  logic [2:0]            arprot;
  logic                  arvalid;
  logic                  arready;
  logic [AXI_ID_W-1:0]   rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0]            rresp;
  logic                  rlast;
  logic                  rvalid;
  logic                  rready;

  // I/O port
  logic [IO_ID_W-1:0]    io_awid;
  logic [AXI_ADDR_W-1:0] io_awaddr;
  logic [7:0]            io_awlen;
  logic [2:0]            io_awsize;
  logic [1:0]            io_awburst;
  io_awuser_t            io_awuser;
  logic                  io_awvalid;
  logic                  io_awready;
  logic [AXI_DATA_W-1:0] io_wdata;
  logic [AXI_STRB_W-1:0] io_wstrb;
  logic                  io_wlast;
  logic                  io_wvalid;
  logic                  io_wready;
  logic [IO_ID_W-1:0]    io_bid;
  logic [1:0]            io_bresp;
  logic                  io_bvalid;
  logic                  io_bready;
  logic [IO_ID_W-1:0]    io_arid;
  logic [AXI_ADDR_W-1:0] io_araddr;
  logic [7:0]            io_arlen;
  logic [2:0]            io_arsize;
  logic [1:0]            io_arburst;
  logic                  io_arvalid;
  logic                  io_arready;
  logic [IO_ID_W-1:0]    io_rid;
  logic [AXI_DATA_W-1:0] io_rdata;
  logic [1:0]            io_rresp;
  logic                  io_rlast;
  logic                  io_rvalid;
  logic                  io_rready;

  // Registers
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic                  apb_psel;
  logic                  apb_penable;
  logic                  apb_pwrite;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [3:0]            apb_pstrb;
  logic [2:0]            apb_pprot;
  logic                  apb_pready;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic                  apb_pslverr;
  logic                  irq;

  // Agent side of the fabric
  logic          [NUM_PORTS-1:0] agent_req_valid;
  req_flit_t     [NUM_PORTS-1:0] agent_req_flit;
  logic          [NUM_PORTS-1:0] agent_req_ready;
  logic          [NUM_PORTS-1:0] agent_rsp_valid;
  rsp_in_flit_t  [NUM_PORTS-1:0] agent_rsp_flit;
  logic          [NUM_PORTS-1:0] agent_rsp_ready;
  logic          [NUM_PORTS-1:0] agent_dat_valid;
  dat_in_flit_t  [NUM_PORTS-1:0] agent_dat_flit;
  logic          [NUM_PORTS-1:0] agent_dat_ready;
  logic          [NUM_PORTS-1:0] agent_fwd_valid;
  dat_out_flit_t [NUM_PORTS-1:0] agent_fwd_flit;
  logic          [NUM_PORTS-1:0] agent_fwd_ready;
  logic          [NUM_PORTS-1:0] agent_snp_valid;
  snp_flit_t     [NUM_PORTS-1:0] agent_snp_flit;
  logic          [NUM_PORTS-1:0] agent_rsp_out_valid;
  rsp_out_flit_t [NUM_PORTS-1:0] agent_rsp_out_flit;
  logic          [NUM_PORTS-1:0] agent_dat_out_valid;
  dat_out_flit_t [NUM_PORTS-1:0] agent_dat_out_flit;

  sph_top u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .slice_id_i      (slice_id),
      .link_up_o       (link_up),
      .req_valid_i     (req_valid),
      .req_flit_i      (req_flit),
      .req_credit_o    (req_credit),
      .snp_valid_o     (snp_valid),
      .snp_flit_o      (snp_flit),
      .snp_credit_i    (snp_credit),
      .rsp_in_valid_i  (rsp_in_valid),
      .rsp_in_flit_i   (rsp_in_flit),
      .rsp_in_credit_o (rsp_in_credit),
      .rsp_out_valid_o (rsp_out_valid),
      .rsp_out_flit_o  (rsp_out_flit),
      .rsp_out_credit_i(rsp_out_credit),
      .dat_in_valid_i  (dat_in_valid),
      .dat_in_flit_i   (dat_in_flit),
      .dat_in_credit_o (dat_in_credit),
      .dat_out_valid_o (dat_out_valid),
      .dat_out_flit_o  (dat_out_flit),
      .dat_out_credit_i(dat_out_credit),
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (awsize),
      .m_axi_awburst_o (awburst),
      .m_axi_awcache_o (awcache),
      .m_axi_awprot_o  (awprot),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (awready),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (wready),
      .m_axi_bid_i     (bid),
      .m_axi_bresp_i   (bresp),
      .m_axi_bvalid_i  (bvalid),
      .m_axi_bready_o  (bready),
      .m_axi_arid_o    (arid),
      .m_axi_araddr_o  (araddr),
      .m_axi_arlen_o   (arlen),
      .m_axi_arsize_o  (arsize),
      .m_axi_arburst_o (arburst),
      .m_axi_arcache_o (arcache),
      .m_axi_arprot_o  (arprot),
      .m_axi_arvalid_o (arvalid),
      .m_axi_arready_i (arready),
      .m_axi_rid_i     (rid),
      .m_axi_rdata_i   (rdata),
      .m_axi_rresp_i   (rresp),
      .m_axi_rlast_i   (rlast),
      .m_axi_rvalid_i  (rvalid),
      .m_axi_rready_o  (rready),
      .s_axi_awid_i    (io_awid),
      .s_axi_awaddr_i  (io_awaddr),
      .s_axi_awlen_i   (io_awlen),
      .s_axi_awsize_i  (io_awsize),
      .s_axi_awburst_i (io_awburst),
      .s_axi_awuser_i  (io_awuser),
      .s_axi_awvalid_i (io_awvalid),
      .s_axi_awready_o (io_awready),
      .s_axi_wdata_i   (io_wdata),
      .s_axi_wstrb_i   (io_wstrb),
      .s_axi_wlast_i   (io_wlast),
      .s_axi_wvalid_i  (io_wvalid),
      .s_axi_wready_o  (io_wready),
      .s_axi_bid_o     (io_bid),
      .s_axi_bresp_o   (io_bresp),
      .s_axi_bvalid_o  (io_bvalid),
      .s_axi_bready_i  (io_bready),
      .s_axi_arid_i    (io_arid),
      .s_axi_araddr_i  (io_araddr),
      .s_axi_arlen_i   (io_arlen),
      .s_axi_arsize_i  (io_arsize),
      .s_axi_arburst_i (io_arburst),
      .s_axi_arvalid_i (io_arvalid),
      .s_axi_arready_o (io_arready),
      .s_axi_rid_o     (io_rid),
      .s_axi_rdata_o   (io_rdata),
      .s_axi_rresp_o   (io_rresp),
      .s_axi_rlast_o   (io_rlast),
      .s_axi_rvalid_o  (io_rvalid),
      .s_axi_rready_i  (io_rready),
      .apb_paddr_i     (apb_paddr),
      .apb_psel_i      (apb_psel),
      .apb_penable_i   (apb_penable),
      .apb_pwrite_i    (apb_pwrite),
      .apb_pwdata_i    (apb_pwdata),
      .apb_pstrb_i     (apb_pstrb),
      .apb_pprot_i     (apb_pprot),
      .apb_pready_o    (apb_pready),
      .apb_prdata_o    (apb_prdata),
      .apb_pslverr_o   (apb_pslverr),
      .irq_o           (irq)
  );

  sph_tb_io_master u_io (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .link_up_i(link_up),
      .junk_i   (junk),
      .slice_i  (slice_id),
      .awid_o   (io_awid),
      .awaddr_o (io_awaddr),
      .awlen_o  (io_awlen),
      .awsize_o (io_awsize),
      .awburst_o(io_awburst),
      .awuser_o (io_awuser),
      .awvalid_o(io_awvalid),
      .awready_i(io_awready),
      .wdata_o  (io_wdata),
      .wstrb_o  (io_wstrb),
      .wlast_o  (io_wlast),
      .wvalid_o (io_wvalid),
      .wready_i (io_wready),
      .bid_i    (io_bid),
      .bresp_i  (io_bresp),
      .bvalid_i (io_bvalid),
      .bready_o (io_bready),
      .arid_o   (io_arid),
      .araddr_o (io_araddr),
      .arlen_o  (io_arlen),
      .arsize_o (io_arsize),
      .arburst_o(io_arburst),
      .arvalid_o(io_arvalid),
      .arready_i(io_arready),
      .rid_i    (io_rid),
      .rdata_i  (io_rdata),
      .rresp_i  (io_rresp),
      .rlast_i  (io_rlast),
      .rvalid_i (io_rvalid),
      .rready_o (io_rready)
  );

  sph_tb_apb u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .junk_i   (junk),
      .paddr_o  (apb_paddr),
      .psel_o   (apb_psel),
      .penable_o(apb_penable),
      .pwrite_o (apb_pwrite),
      .pwdata_o (apb_pwdata),
      .pstrb_o  (apb_pstrb),
      .pprot_o  (apb_pprot),
      .pready_i (apb_pready),
      .prdata_i (apb_prdata),
      .pslverr_i(apb_pslverr),
      .irq_i    (irq)
  );

  sph_tb_fabric #(
      .NUM_PORTS(NUM_PORTS)
  ) u_fabric (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .link_up_i        (link_up),
      .junk_i           (junk),
      .req_valid_o      (req_valid),
      .req_flit_o       (req_flit),
      .req_credit_i     (req_credit),
      .snp_valid_i      (snp_valid),
      .snp_flit_i       (snp_flit),
      .snp_credit_o     (snp_credit),
      .rsp_in_valid_o   (rsp_in_valid),
      .rsp_in_flit_o    (rsp_in_flit),
      .rsp_in_credit_i  (rsp_in_credit),
      .rsp_out_valid_i  (rsp_out_valid),
      .rsp_out_flit_i   (rsp_out_flit),
      .rsp_out_credit_o (rsp_out_credit),
      .dat_in_valid_o   (dat_in_valid),
      .dat_in_flit_o    (dat_in_flit),
      .dat_in_credit_i  (dat_in_credit),
      .dat_out_valid_i  (dat_out_valid),
      .dat_out_flit_i   (dat_out_flit),
      .dat_out_credit_o (dat_out_credit),
      .agent_req_valid_i(agent_req_valid),
      .agent_req_flit_i (agent_req_flit),
      .agent_req_ready_o(agent_req_ready),
      .agent_rsp_valid_i(agent_rsp_valid),
      .agent_rsp_flit_i (agent_rsp_flit),
      .agent_rsp_ready_o(agent_rsp_ready),
      .agent_dat_valid_i(agent_dat_valid),
      .agent_dat_flit_i (agent_dat_flit),
      .agent_dat_ready_o(agent_dat_ready),
      .agent_fwd_valid_i(agent_fwd_valid),
      .agent_fwd_flit_i (agent_fwd_flit),
      .agent_fwd_ready_o(agent_fwd_ready),
      .agent_snp_valid_o(agent_snp_valid),
      .agent_snp_flit_o (agent_snp_flit),
      .agent_rsp_valid_o(agent_rsp_out_valid),
      .agent_rsp_flit_o (agent_rsp_out_flit),
      .agent_dat_valid_o(agent_dat_out_valid),
      .agent_dat_flit_o (agent_dat_out_flit)
  );

  sph_tb_mem u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast),
      .rvalid_o (rvalid),
      .rready_i (rready)
  );

  sph_tb_monitor #(
      .NUM_PORTS(NUM_PORTS)
  ) u_monitor (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .junk_i           (junk),
      .req_valid_i      (req_valid),
      .req_flit_i       (req_flit),
      .snp_valid_i      (snp_valid),
      .snp_flit_i       (snp_flit),
      .rsp_in_valid_i   (rsp_in_valid),
      .rsp_in_flit_i    (rsp_in_flit),
      .rsp_out_valid_i  (rsp_out_valid),
      .rsp_out_flit_i   (rsp_out_flit),
      .dat_in_valid_i   (dat_in_valid),
      .dat_in_flit_i    (dat_in_flit),
      .dat_out_valid_i  (dat_out_valid),
      .dat_out_flit_i   (dat_out_flit),
      .arvalid_i        (arvalid),
      .araddr_i         (araddr),
      .agent_fwd_valid_i(agent_fwd_valid),
      .agent_fwd_ready_i(agent_fwd_ready),
      .agent_fwd_flit_i (agent_fwd_flit),
      .agent_rsp_valid_i(agent_rsp_out_valid),
      .agent_rsp_flit_i (agent_rsp_out_flit)
  );

  sph_tb_home_check u_home_check (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .slice_i(u_dut.slice_id_i)
  );

  // Outputs in reset, link-up timing and fixed AXI fields
  int     reset_edges = 0;
  longint release_cycle = -1;
  bit     link_up_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_edges <= reset_edges + 1;
      release_cycle <= -1;
      link_up_seen <= 1'b0;
      if (reset_edges >= 2 &&
          ({link_up, req_credit, snp_valid, rsp_in_credit, rsp_out_valid, dat_in_credit, dat_out_valid,
            irq, awvalid, wvalid, bready, arvalid, rready, io_awready, io_wready, io_bvalid, io_arready,
            io_rvalid} !== '0)) begin
        $error("a valid, ready, credit or link-up output is not low in reset");
      end
    end else begin
      reset_edges <= 0;
      if (release_cycle < 0) release_cycle <= cycle;
      if (link_up === 1'b1 && !link_up_seen) begin
        link_up_seen <= 1'b1;
        if (cycle - release_cycle - 1 < longint'(SF_BANK_SETS) ||
            cycle - release_cycle - 1 > longint'(SF_BANK_SETS + 16)) begin
          $error("link-up rose %0d cycles after reset, expected %0d to %0d", cycle - release_cycle - 1,
                 SF_BANK_SETS, SF_BANK_SETS + 16);
        end
      end
      if (link_up !== 1'b1 && (arvalid === 1'b1 || awvalid === 1'b1)) begin
        $error("memory transaction started before link-up");
      end
      if (arvalid && (arcache != 4'b0011 || arprot != 3'b000 || 32'(arid) >= sph_cfg_pkg::NUM_TRACKERS)) begin
        $error("read with ARID %0d, ARCACHE %b, ARPROT %b", arid, arcache, arprot);
      end
      if (awvalid && (awcache != 4'b0011 || awprot != 3'b000 || 32'(awid) >= sph_cfg_pkg::WB_ENTRIES)) begin
        $error("write with AWID %0d, AWCACHE %b, AWPROT %b", awid, awcache, awprot);
      end
    end
  end

  // Control outputs known out of reset
  // A gate netlist starts from X, so every valid, ready and credit, link-up,
  // the interrupt and the APB ready must be known once reset ends. In a
  // two-state simulator this check cannot fire.
  logic [18:0] control_outputs;
  longint unsigned control_checks = 0;

  assign control_outputs = {link_up, req_credit, snp_valid, rsp_in_credit, rsp_out_valid, dat_in_credit,
                            dat_out_valid, irq, awvalid, wvalid, bready, arvalid, rready, io_awready, io_wready,
                            io_bvalid, io_arready, io_rvalid, apb_pready};

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      control_checks <= control_checks + 1;
      if ($isunknown(control_outputs)) begin
        $error("control output unknown out of reset: %b", control_outputs);
      end
    end
  end

  // Memory writes have every strobe set, except an I/O write to a line that
  // no cache owned, which writes exactly the bytes the I/O master wrote
  longint unsigned               mem_write_lines[$];
  logic [2*AXI_STRB_W-1:0]       mem_write_strobes[$];
  logic [2*AXI_STRB_W-1:0]       mem_strobes;
  int unsigned                   mem_beat;
  logic [2*AXI_STRB_W-1:0]       strobes_of_line[longint];

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_write_lines.delete();
      mem_write_strobes.delete();
      mem_beat = 0;
    end else begin
      if (awvalid && awready) mem_write_lines.push_back(longint'(awaddr >> LINE_OFFSET_W));
      if (wvalid && wready) begin
        if (mem_beat < BEATS_PER_LINE) mem_strobes[mem_beat*AXI_STRB_W+:AXI_STRB_W] = wstrb;
        mem_beat++;
        if (wlast) begin
          mem_write_strobes.push_back(mem_strobes);
          mem_beat = 0;
        end
      end
      while (mem_write_lines.size() != 0 && mem_write_strobes.size() != 0) begin
        automatic longint unsigned line = mem_write_lines.pop_front();
        automatic logic [2*AXI_STRB_W-1:0] strobes = mem_write_strobes.pop_front();
        strobes_of_line[longint'(line)] = strobes;
        if (strobes != '1 && !u_io.take_partial(line, strobes)) begin
          $error("memory write of line 0x%0h with strobes %h, and no I/O write to an unowned line wrote those bytes",
                 line, strobes);
        end
      end
    end
  end

  // Home ids in snoops, completions and done-acks
  typedef struct {
    snp_op_e op;
    int      dst;
    int      hid;
    int      ack_hid;
    longint  cycle;
  } snoop_record_t;

  snoop_record_t snoop_log[longint][$];
  int unsigned   slot_snoops;
  int unsigned   slot_dirty_answers;

  always @(posedge clk) begin
    if (rst_n) begin
      if (snp_valid) begin
        if (!hid_is_tracker(snp_flit.hid) && !hid_is_slot(snp_flit.hid)) begin
          $error("snoop to agent %0d line 0x%0h from home id %0d, which is no tracker or slot", snp_flit.dst,
                 snp_flit.line, snp_flit.hid);
        end
        if (hid_is_slot(snp_flit.hid)) begin
          slot_snoops++;
          if (!(snp_flit.op inside {SNP_RECALL, SNP_KILL, SNP_KILL_ALL, SNP_RECOVER})) begin
            $error("back-invalidation slot %0d sent %s for line 0x%0h", snp_flit.hid, snp_flit.op.name(),
                   snp_flit.line);
          end
        end
        if (snp_flit.op inside {SNP_FWD_SHARED, SNP_FWD_OWNED} && snp_flit.ack_hid != snp_flit.hid &&
            !hid_is_done_ack(snp_flit.ack_hid)) begin
          $error("forward for line 0x%0h from home id %0d names %0d for the done-ack", snp_flit.line,
                 snp_flit.hid, snp_flit.ack_hid);
        end
        snoop_log[longint'(snp_flit.line)].push_back('{op: snp_flit.op, dst: int'(snp_flit.dst),
                                                      hid: int'(snp_flit.hid), ack_hid: int'(snp_flit.ack_hid),
                                                      cycle: cycle});
      end
      if (dat_out_valid && !hid_is_tracker(dat_out_flit.hid) && !hid_is_done_ack(dat_out_flit.hid)) begin
        $error("%s to agent %0d line 0x%0h names home id %0d", dat_out_flit.op.name(), dat_out_flit.dst,
               dat_out_flit.line, dat_out_flit.hid);
      end
      if (rsp_out_valid && rsp_out_flit.op == ROUT_UPGRADED && !hid_is_tracker(rsp_out_flit.hid) &&
          !hid_is_done_ack(rsp_out_flit.hid)) begin
        $error("upgraded to agent %0d line 0x%0h names home id %0d", rsp_out_flit.dst, rsp_out_flit.line,
               rsp_out_flit.hid);
      end
      if (rsp_in_valid && !junk && rsp_in_flit.op == RIN_DONE_ACK && !hid_is_tracker(rsp_in_flit.hid) &&
          !hid_is_done_ack(rsp_in_flit.hid) && int'(rsp_in_flit.src) != u_home_check.stray_agent) begin
        $error("done-ack from agent %0d names home id %0d", rsp_in_flit.src, rsp_in_flit.hid);
      end

      // Dirty data taken in, for the memory write order
      if (dat_in_valid && !junk && dat_in_flit.beat == 1'b0) begin
        u_mem.note_accepted(longint'(dat_in_flit.line), longint'(dat_in_flit.data[63:0]));
        if (dat_in_flit.op == DIN_SNOOP_DATA && hid_is_slot(dat_in_flit.hid) &&
            dat_in_flit.state inside {ST_M, ST_O}) begin
          slot_dirty_answers++;
        end
      end
    end
  end

  // Holder answers per line, and how many were in when each completion left
  longint open_snoop_line[int];
  int     line_holder_answers[longint];
  int     holders_at_completion[longint][int];

  function automatic void count_answer(int agent, int hid, state_e state);
    int key = agent * 1024 + hid;
    longint line;
    if (!open_snoop_line.exists(key)) return;
    line = open_snoop_line[key];
    open_snoop_line.delete(key);
    if (state == ST_I) return;
    if (!line_holder_answers.exists(line)) line_holder_answers[line] = 0;
    line_holder_answers[line]++;
  endfunction

  function automatic void note_completion(longint line, int agent);
    holders_at_completion[line][agent] = line_holder_answers.exists(line) ? line_holder_answers[line] : 0;
  endfunction

  function automatic void clear_line_answers(longint line);
    if (line_holder_answers.exists(line)) line_holder_answers.delete(line);
    if (holders_at_completion.exists(line)) holders_at_completion.delete(line);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      open_snoop_line.delete();
    end else begin
      if (snp_valid) open_snoop_line[int'(snp_flit.dst) * 1024 + int'(snp_flit.hid)] = longint'(snp_flit.line);
      if (rsp_in_valid && !junk && rsp_in_flit.op != RIN_DONE_ACK) begin
        count_answer(int'(rsp_in_flit.src), int'(rsp_in_flit.hid), rsp_in_flit.state);
      end
      if (dat_in_valid && !junk && dat_in_flit.beat == 1'b0 && dat_in_flit.op == DIN_SNOOP_DATA) begin
        count_answer(int'(dat_in_flit.src), int'(dat_in_flit.hid), dat_in_flit.state);
      end
      if (dat_out_valid && dat_out_flit.beat == 1'b0) note_completion(longint'(dat_out_flit.line), int'(dat_out_flit.dst));
      if (rsp_out_valid && rsp_out_flit.op == ROUT_UPGRADED) begin
        note_completion(longint'(rsp_out_flit.line), int'(rsp_out_flit.dst));
      end
      for (int a = 0; a < NUM_PORTS; a++) begin
        if (agent_fwd_valid[a] && agent_fwd_ready[a] && agent_fwd_flit[a].beat == 1'b0) begin
          note_completion(longint'(agent_fwd_flit[a].line), int'(agent_fwd_flit[a].dst));
        end
      end
    end
  end

  function automatic void clear_snoop_log();
    snoop_log.delete();
  endfunction

  // Occupancy for the throughput report. Trackers and write-back entries are
  // read from documented unit ports, done-ack names from the links.
  bit          occupancy_on = 1'b0;
  int unsigned trackers_busy;
  int          wb_busy;
  bit          done_ack_named[int];
  longint      occupancy_samples;
  longint      trackers_sum;
  longint      done_ack_sum;
  longint      wb_sum;
  int unsigned trackers_peak;
  int unsigned done_ack_peak;
  int          wb_peak;
  int unsigned completions_to_done_ack;
  int unsigned completions_to_tracker;

  function automatic void start_occupancy_probe();
    occupancy_on = 1'b1;
    occupancy_samples = 0;
    trackers_sum = 0;
    done_ack_sum = 0;
    wb_sum = 0;
    trackers_peak = 0;
    done_ack_peak = 0;
    wb_peak = 0;
    completions_to_done_ack = 0;
    completions_to_tracker = 0;
    park_sum = 0;
    park_peak = 0;
    park_full_cycles = 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_busy <= 0;
      done_ack_named.delete();
    end else begin
      int unsigned busy;
      busy = 0;
`ifndef SPH_NETLIST
      for (int t = 0; t < int'(sph_cfg_pkg::NUM_TRACKERS); t++) begin
        if (u_dut.u_tracker_array.trk_free_o[t] !== 1'b1) busy++;
      end
      wb_busy <= wb_busy + int'(u_dut.u_mem_axi.wb_alloc_valid_i === 1'b1) +
          int'(u_dut.u_mem_axi.mw_valid_i === 1'b1 && u_dut.u_mem_axi.mw_ready_o === 1'b1) -
          int'(bvalid === 1'b1 && bready === 1'b1);
`endif
      trackers_busy = busy;
      if (snp_valid && snp_flit.op inside {SNP_FWD_SHARED, SNP_FWD_OWNED} && hid_is_done_ack(snp_flit.ack_hid)) begin
        done_ack_named[int'(snp_flit.ack_hid)] = 1'b1;
      end
      if (dat_out_valid && dat_out_flit.beat == 1'b0 && hid_is_done_ack(dat_out_flit.hid)) begin
        done_ack_named[int'(dat_out_flit.hid)] = 1'b1;
      end
      if (occupancy_on && dat_out_valid && dat_out_flit.beat == 1'b0) begin
        if (hid_is_done_ack(dat_out_flit.hid)) completions_to_done_ack++;
        else completions_to_tracker++;
      end
      if (occupancy_on && snp_valid && snp_flit.op inside {SNP_FWD_SHARED, SNP_FWD_OWNED}) begin
        if (hid_is_done_ack(snp_flit.ack_hid)) completions_to_done_ack++;
        else completions_to_tracker++;
      end
      if (rsp_out_valid && rsp_out_flit.op == ROUT_UPGRADED && hid_is_done_ack(rsp_out_flit.hid)) begin
        done_ack_named[int'(rsp_out_flit.hid)] = 1'b1;
      end
      if (rsp_in_valid && !junk && rsp_in_flit.op == RIN_DONE_ACK && done_ack_named.exists(int'(rsp_in_flit.hid))) begin
        done_ack_named.delete(int'(rsp_in_flit.hid));
      end
      if (occupancy_on) begin
        occupancy_samples++;
        trackers_sum += longint'(busy);
        done_ack_sum += longint'(done_ack_named.num());
        wb_sum += longint'(wb_busy);
        if (busy > trackers_peak) trackers_peak = busy;
        if (done_ack_named.num() > done_ack_peak) done_ack_peak = done_ack_named.num();
        if (wb_busy > wb_peak) wb_peak = wb_busy;
      end
    end
  end

  // Requests take trackers in the order they arrived on the request link. One
  // that a later request passed must have been refused, so it waits here for
  // its retry until the end of the test.
  int          arrival_queue[$];
  bit          passed_over[int];
  int unsigned allocations_in_order;

  function automatic int arrival_index(int key);
    foreach (arrival_queue[i]) begin
      if (arrival_queue[i] == key) return i;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      arrival_queue.delete();
      passed_over.delete();
    end else begin
      int key;
      int index;
      if (req_valid && !junk && req_flit.op inside {REQ_FETCH_SHARED, REQ_FETCH_OWNED, REQ_UPGRADE, REQ_ATOMIC}) begin
        arrival_queue.push_back(int'(req_flit.src) * 256 + int'(req_flit.txn));
      end
`ifndef SPH_NETLIST
      if (u_dut.u_ingress.alloc_valid_o === 1'b1 &&
          !(u_dut.u_ingress.alloc_req_o.op inside {HOP_IO_READ, HOP_IO_WRITE})) begin
        key = int'(u_dut.u_ingress.alloc_req_o.agent) * 256 + int'(u_dut.u_ingress.alloc_req_o.txn);
        index = arrival_index(key);
        if (passed_over.exists(key)) begin
          $error("agent %0d txn %0d took tracker %0d after later requests had taken theirs", key / 256, key % 256,
                 u_dut.u_ingress.alloc_tracker_o);
          passed_over.delete(key);
        end else if (index < 0) begin
          $error("tracker %0d taken by agent %0d txn %0d, which is not waiting for one",
                 u_dut.u_ingress.alloc_tracker_o, key / 256, key % 256);
        end else begin
          for (int i = 0; i < index; i++) passed_over[arrival_queue.pop_front()] = 1'b1;
          void'(arrival_queue.pop_front());
          allocations_in_order++;
        end
      end
`endif
      if (rsp_out_valid && rsp_out_flit.op == ROUT_RETRY) begin
        key = int'(rsp_out_flit.dst) * 256 + int'(rsp_out_flit.txn);
        index = arrival_index(key);
        if (passed_over.exists(key)) passed_over.delete(key);
        else if (index >= 0) arrival_queue.delete(index);
      end
    end
  end

  // Park counts from the ingress ports, and the longest run of cycles in which
  // requests were parked and a tracker stood free, but none was taken
  int unsigned park_used;
  int unsigned park_kept;
  bit          park_idle_check = 1'b0;
  int unsigned park_idle_run;
  int unsigned park_idle_longest;
  longint      park_sum;
  int unsigned park_peak;
  int unsigned park_full_cycles;

  // The same run with the cycles left out in which lane R had a reason of its
  // own to pass no parked request. It grants in cycle 1 only while
  // lane_ready_i is high and allocates in cycle 2, so a cycle without an
  // allocation is excused by no bank room in the cycle before, or by a woken
  // waiter's lookup, which comes without an allocation. Excused cycles neither
  // count nor end a run.
  int unsigned park_lane_idle_run;
  int unsigned park_lane_idle_longest;
  bit          lane_room_q;

  always_comb begin
`ifndef SPH_NETLIST
    park_used = int'(u_dut.u_ingress.park_used_o);
    park_kept = int'(u_dut.u_ingress.park_kept_o);
`else
    park_used = 0;
    park_kept = 0;
`endif
  end

  // A tracker's free flag is registered and stays up for a few cycles after
  // the ingress takes it, so a tracker counts as free only when no allocation
  // named it in the last three cycles
  int unsigned claimed_for[int];
  int unsigned trackers_unclaimed;

  always @(posedge clk) begin
    if (!rst_n) begin
      park_idle_run <= 0;
      park_lane_idle_run <= 0;
      lane_room_q <= 1'b0;
      claimed_for.delete();
    end else begin
      int unsigned unclaimed;
      int settled[$];
      bit allocating;
      bit woken_lookup;
      unclaimed = 0;
      allocating = 1'b0;
      woken_lookup = 1'b0;
      foreach (claimed_for[t]) begin
        if (claimed_for[t] <= 1) settled.push_back(t);
        else claimed_for[t]--;
      end
      foreach (settled[i]) claimed_for.delete(settled[i]);
`ifndef SPH_NETLIST
      allocating = u_dut.u_ingress.alloc_valid_o === 1'b1;
      woken_lookup = u_dut.u_ingress.lane_lk_valid_o === 1'b1 && !allocating;
      lane_room_q <= u_dut.u_ingress.lane_ready_i === 1'b1;
      if (allocating) claimed_for[int'(u_dut.u_ingress.alloc_tracker_o)] = 3;
      for (int t = 0; t < int'(sph_cfg_pkg::NUM_TRACKERS); t++) begin
        if (u_dut.u_tracker_array.trk_free_o[t] === 1'b1 && !claimed_for.exists(t)) unclaimed++;
      end
`endif
      trackers_unclaimed = unclaimed;
      if (park_used + park_kept > PARK_SIZE) begin
        $error("park holds %0d requests and keeps %0d entries, more than its %0d", park_used, park_kept, PARK_SIZE);
      end
      if (park_used != 0 && unclaimed != 0 && !allocating) begin
        park_idle_run <= park_idle_run + 1;
        if (park_idle_check && park_idle_run + 1 > park_idle_longest) park_idle_longest = park_idle_run + 1;
      end else begin
        park_idle_run <= 0;
      end
      if (park_used == 0 || unclaimed == 0 || allocating) begin
        park_lane_idle_run <= 0;
      end else if (lane_room_q && !woken_lookup) begin
        park_lane_idle_run <= park_lane_idle_run + 1;
        if (park_idle_check && park_lane_idle_run + 1 > park_lane_idle_longest) begin
          park_lane_idle_longest = park_lane_idle_run + 1;
        end
      end
      if (occupancy_on) begin
        park_sum += longint'(park_used);
        if (park_used > park_peak) park_peak = park_used;
        if (park_used + park_kept == PARK_SIZE) park_full_cycles++;
      end
    end
  end

  // Stashes at the slice's ports: each stash snoop with its answer, its fill
  // and the fill's done-ack, and the stashed writes' AW and B handshakes
  typedef struct {
    longint line;
    int     target;
    int     hid;
    longint sent;
    longint answered;
    bit     accepted;
    longint fill_sent;
    longint fill_last;
    longint fill_delivered;
    int     fill_hid;
    longint done_ack;
    bit     target_unallocated;
    int     write;
  } stash_record_t;

  typedef struct {
    longint     line;
    int         id;
    io_awuser_t user;
    longint     aw;
    longint     bresp;
  } stash_write_t;

  stash_record_t stash_log[$];
  stash_write_t  stash_writes[$];
  int            stash_waiting_answer[int];
  int            stash_waiting_fill[longint];
  int            stash_waiting_ack[int];
  int            stash_waiting_last[int];
  int            stash_waiting_delivery[int];
  longint        first_phase_open[int];
  snp_op_e       first_phase_op[int];
  int            io_write_order[int][$];
  int unsigned   stash_snoops_seen;
  int unsigned   stash_accepts_seen;
  int unsigned   stash_declines_seen;
  int unsigned   stash_fills_seen;
  int unsigned   stash_rule_errors;
  longint        io_request_seen[longint];
  bit            io_request_probe = 1'b0;

  function automatic void clear_stash_log();
    stash_log.delete();
    stash_writes.delete();
    stash_waiting_answer.delete();
    stash_waiting_fill.delete();
    stash_waiting_ack.delete();
    stash_waiting_last.delete();
    stash_waiting_delivery.delete();
    io_request_seen.delete();
    strobes_of_line.delete();
  endfunction

  function automatic void stash_rule(string what);
    stash_rule_errors++;
    $error("stash: %s", what);
  endfunction

  function automatic longint stash_fill_key(longint line, int agent);
    return line * 64 + longint'(agent);
  endfunction

  // An accepted stash whose write has had its response waits for its fill
  function automatic int stash_fills_owed();
    int owed = 0;
    foreach (stash_waiting_fill[key]) begin
      int write = stash_log[stash_waiting_fill[key]].write;
      if (write >= 0 && stash_writes[write].bresp >= 0) owed++;
    end
    return owed;
  endfunction

  // A stray answer of a kind that the snoop does not ask for leaves it open
  function automatic bit answers_first_phase(snp_op_e snoop, rin_op_e answer);
    if (answer == RIN_FWD_DONE) return snoop inside {SNP_FWD_SHARED, SNP_FWD_OWNED};
    return answer == RIN_SNOOP_ACK;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      stash_waiting_answer.delete();
      stash_waiting_fill.delete();
      stash_waiting_ack.delete();
      stash_waiting_last.delete();
      stash_waiting_delivery.delete();
      first_phase_open.delete();
      first_phase_op.delete();
      io_write_order.delete();
    end else begin
      int key;
      int index;

      // A stash snoop leaves only once the target has answered every first
      // phase snoop of its tracker, and names a tracker
      if (snp_valid && snp_flit.op == SNP_STASH) begin
        key = int'(snp_flit.dst) * 1024 + int'(snp_flit.hid);
        stash_snoops_seen++;
        if (!hid_is_tracker(snp_flit.hid)) begin
          stash_rule($sformatf("stash snoop of line 0x%0h from home id %0d, which is no tracker", snp_flit.line,
                               snp_flit.hid));
        end
        if (first_phase_open.exists(key) && first_phase_open[key] == longint'(snp_flit.line)) begin
          stash_rule($sformatf("stash snoop of line 0x%0h to agent %0d before its answer to the first phase",
                               snp_flit.line, snp_flit.dst));
        end
        if (stash_waiting_answer.exists(key)) begin
          stash_rule($sformatf("second stash snoop to agent %0d from home id %0d", snp_flit.dst, snp_flit.hid));
        end
        stash_log.push_back('{line: longint'(snp_flit.line), target: int'(snp_flit.dst), hid: int'(snp_flit.hid),
                              sent: cycle, answered: -1, accepted: 1'b0, fill_sent: -1, fill_last: -1,
                              fill_delivered: -1, fill_hid: -1, done_ack: -1, target_unallocated: 1'b0,
                              write: -1});
        for (int w = stash_writes.size() - 1; w >= 0; w--) begin
          if (stash_writes[w].line == longint'(snp_flit.line)) begin
            stash_log[$].write = w;
            break;
          end
        end
        foreach (arrival_queue[i]) begin
          if (arrival_queue[i] / 256 == int'(snp_flit.dst)) stash_log[$].target_unallocated = 1'b1;
        end
        stash_waiting_answer[key] = stash_log.size() - 1;
      end else if (snp_valid) begin
        key = int'(snp_flit.dst) * 1024 + int'(snp_flit.hid);
        first_phase_open[key] = longint'(snp_flit.line);
        first_phase_op[key] = snp_flit.op;
      end

      // Answers: stash-accept, or snoop-ack I for a decline, and nothing else
      if (rsp_in_valid && !junk) begin
        key = int'(rsp_in_flit.src) * 1024 + int'(rsp_in_flit.hid);
        if (rsp_in_flit.op == RIN_DONE_ACK) begin
          if (stash_waiting_ack.exists(key)) begin
            stash_log[stash_waiting_ack[key]].done_ack = cycle;
            stash_waiting_ack.delete(key);
          end
        end else if (stash_waiting_answer.exists(key) && (rsp_in_flit.op inside {RIN_STASH_ACCEPT, RIN_SNOOP_ACK} ||
                                                          int'(rsp_in_flit.src) != u_home_check.stray_agent)) begin
          index = stash_waiting_answer[key];
          stash_waiting_answer.delete(key);
          stash_log[index].answered = cycle;
          if (rsp_in_flit.state != ST_I || !(rsp_in_flit.op inside {RIN_STASH_ACCEPT, RIN_SNOOP_ACK})) begin
            stash_rule($sformatf("agent %0d answered the stash of line 0x%0h with %s in %s", rsp_in_flit.src,
                                 stash_log[index].line, rsp_in_flit.op.name(), rsp_in_flit.state.name()));
          end
          if (rsp_in_flit.op == RIN_STASH_ACCEPT) begin
            stash_log[index].accepted = 1'b1;
            stash_accepts_seen++;
            stash_waiting_fill[stash_fill_key(stash_log[index].line, stash_log[index].target)] = index;
          end else begin
            stash_declines_seen++;
          end
        end else if (rsp_in_flit.op == RIN_STASH_ACCEPT && int'(rsp_in_flit.src) != u_home_check.stray_agent) begin
          stash_rule($sformatf("stash-accept from agent %0d for home id %0d, which sent it no stash snoop",
                               rsp_in_flit.src, rsp_in_flit.hid));
        end else if (first_phase_open.exists(key) && answers_first_phase(first_phase_op[key], rsp_in_flit.op)) begin
          first_phase_open.delete(key);
        end
      end
      if (dat_in_valid && !junk && dat_in_flit.beat == 1'b0 && dat_in_flit.op == DIN_SNOOP_DATA) begin
        key = int'(dat_in_flit.src) * 1024 + int'(dat_in_flit.hid);
        if (stash_waiting_answer.exists(key) && int'(dat_in_flit.src) != u_home_check.stray_agent) begin
          stash_rule($sformatf("agent %0d answered the stash of line 0x%0h with snoop data", dat_in_flit.src,
                               dat_in_flit.line));
        end
        if (first_phase_open.exists(key) && first_phase_op[key] inside {SNP_RECALL, SNP_RECOVER, SNP_COPY}) begin
          first_phase_open.delete(key);
        end
      end

      // The stash fill: state E, txn 0, after the accept and after every
      // answer of the first phase
      if (dat_out_valid && dat_out_flit.op == DOUT_FILL) begin
        longint fill_key;
        fill_key = stash_fill_key(longint'(dat_out_flit.line), int'(dat_out_flit.dst));
        if (dat_out_flit.beat == 1'b0 && stash_waiting_fill.exists(fill_key)) begin
          index = stash_waiting_fill[fill_key];
          stash_waiting_fill.delete(fill_key);
          stash_fills_seen++;
          stash_log[index].fill_sent = cycle;
          stash_log[index].fill_hid = int'(dat_out_flit.hid);
          if (dat_out_flit.state != ST_E || dat_out_flit.txn != '0) begin
            stash_rule($sformatf("stash fill of line 0x%0h to agent %0d in %s with txn %0d", dat_out_flit.line,
                                 dat_out_flit.dst, dat_out_flit.state.name(), dat_out_flit.txn));
          end
          foreach (first_phase_open[k]) begin
            if (k % 1024 == stash_log[index].hid && first_phase_open[k] == longint'(dat_out_flit.line)) begin
              stash_rule($sformatf("stash fill of line 0x%0h before agent %0d answered the first phase",
                                   dat_out_flit.line, k / 1024));
            end
          end
          stash_waiting_ack[int'(dat_out_flit.dst) * 1024 + int'(dat_out_flit.hid)] = index;
          stash_waiting_last[int'(dat_out_flit.dst)] = index;
          stash_waiting_delivery[int'(dat_out_flit.dst)] = index;
        end else if (dat_out_flit.beat == 1'b1 && stash_waiting_last.exists(int'(dat_out_flit.dst))) begin
          stash_log[stash_waiting_last[int'(dat_out_flit.dst)]].fill_last = cycle;
          stash_waiting_last.delete(int'(dat_out_flit.dst));
        end else if (dat_out_flit.beat == 1'b0) begin
          foreach (stash_waiting_answer[k]) begin
            if (k / 1024 == int'(dat_out_flit.dst) && stash_log[stash_waiting_answer[k]].line ==
                longint'(dat_out_flit.line)) begin
              stash_rule($sformatf("fill of line 0x%0h to agent %0d before it answered its stash snoop",
                                   dat_out_flit.line, dat_out_flit.dst));
            end
          end
        end
      end
      for (int a = 0; a < NUM_PORTS; a++) begin
        if (agent_dat_out_valid[a] && agent_dat_out_flit[a].beat == 1'b0 && stash_waiting_delivery.exists(a) &&
            longint'(agent_dat_out_flit[a].line) == stash_log[stash_waiting_delivery[a]].line) begin
          stash_log[stash_waiting_delivery[a]].fill_delivered = cycle;
          stash_waiting_delivery.delete(a);
        end
      end

      // Stashed writes on the I/O port, and which lines are in the write-back buffer
      if (io_awvalid && io_awready) begin
        io_write_order[int'(io_awid)].push_back(stash_writes.size());
        stash_writes.push_back('{line: longint'(io_awaddr >> LINE_OFFSET_W), id: int'(io_awid), user: io_awuser,
                                 aw: cycle, bresp: -1});
      end
      if (io_bvalid && io_bready && io_write_order.exists(int'(io_bid)) && io_write_order[int'(io_bid)].size() != 0) begin
        index = io_write_order[int'(io_bid)].pop_front();
        if (index < stash_writes.size()) stash_writes[index].bresp = cycle;
      end
`ifndef SPH_NETLIST
      if (io_request_probe && u_dut.u_ingress.io_valid_i === 1'b1 &&
          !io_request_seen.exists(longint'(u_dut.u_ingress.io_i.line))) begin
        io_request_seen[longint'(u_dut.u_ingress.io_i.line)] = cycle;
      end
`endif
    end
  end

  // Agents, each driven by a command queue so that tests can address them by number
  typedef enum int {
    CMD_CONFIGURE,
    CMD_LOAD,
    CMD_STORE,
    CMD_EVICT,
    CMD_START_LOAD,
    CMD_START_STORE,
    CMD_START_EVICT,
    CMD_WAIT_IDLE,
    CMD_STATE,
    CMD_VERSION,
    CMD_EVICT_ALL,
    CMD_ATOMIC,
    CMD_START_ATOMIC
  } command_e;

  typedef struct {
    command_e     op;
    longint       line;
    atomic_args_t args;
  } command_t;

  command_t     commands[NUM_PORTS][$];
  bit           agent_busy[NUM_PORTS];
  agent_knobs_t knobs[NUM_PORTS];
  state_e       agent_state[NUM_PORTS];
  longint       agent_version[NUM_PORTS];
  int unsigned  agent_loads[NUM_PORTS];
  int unsigned  agent_stores[NUM_PORTS];
  int unsigned  agent_retries[NUM_PORTS];
  int unsigned  agent_resends[NUM_PORTS];
  int unsigned  agent_snoops[NUM_PORTS];
  int unsigned  agent_atomics[NUM_PORTS];
  longint unsigned agent_atomic_old[NUM_PORTS];

  for (genvar i = 0; i < NUM_PORTS; i++) begin : agent
    sph_tb_agent #(
        .AGENT_ID(i)
    ) u_agent (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .link_up_i  (link_up),
        .req_valid_o(agent_req_valid[i]),
        .req_flit_o (agent_req_flit[i]),
        .req_ready_i(agent_req_ready[i]),
        .rsp_valid_o(agent_rsp_valid[i]),
        .rsp_flit_o (agent_rsp_flit[i]),
        .rsp_ready_i(agent_rsp_ready[i]),
        .dat_valid_o(agent_dat_valid[i]),
        .dat_flit_o (agent_dat_flit[i]),
        .dat_ready_i(agent_dat_ready[i]),
        .fwd_valid_o(agent_fwd_valid[i]),
        .fwd_flit_o (agent_fwd_flit[i]),
        .fwd_ready_i(agent_fwd_ready[i]),
        .snp_valid_i(agent_snp_valid[i]),
        .snp_flit_i (agent_snp_flit[i]),
        .rsp_valid_i(agent_rsp_out_valid[i]),
        .rsp_flit_i (agent_rsp_out_flit[i]),
        .dat_valid_i(agent_dat_out_valid[i]),
        .dat_flit_i (agent_dat_out_flit[i])
    );

    always @(posedge clk) begin
      agent_loads[i] <= u_agent.loads_done;
      agent_stores[i] <= u_agent.stores_done;
      agent_retries[i] <= u_agent.retries_seen;
      agent_resends[i] <= u_agent.resends_seen;
      agent_snoops[i] <= u_agent.snoops_seen;
      agent_atomics[i] <= u_agent.atomics_done;
    end

    initial begin
      command_t command;
      forever begin
        while (commands[i].size() == 0) @(posedge clk);
        command = commands[i][0];
        agent_busy[i] = 1'b1;
        case (command.op)
          CMD_CONFIGURE: u_agent.configure(knobs[i]);
          CMD_LOAD: u_agent.load(command.line);
          CMD_STORE: u_agent.store(command.line);
          CMD_EVICT: u_agent.evict(command.line);
          CMD_START_LOAD: u_agent.start_load(command.line);
          CMD_START_STORE: u_agent.start_store(command.line);
          CMD_START_EVICT: u_agent.start_evict(command.line);
          CMD_WAIT_IDLE: u_agent.wait_idle();
          CMD_STATE: agent_state[i] = u_agent.state_of(command.line);
          CMD_VERSION: agent_version[i] = u_agent.version_of(command.line);
          CMD_EVICT_ALL: u_agent.evict_all();
          CMD_ATOMIC: u_agent.atomic(command.line, command.args, agent_atomic_old[i]);
          CMD_START_ATOMIC: u_agent.start_atomic(command.line, command.args);
          default: ;
        endcase
        void'(commands[i].pop_front());
        agent_busy[i] = 1'b0;
      end
    end
  end

  `include "sph_tb_tests.svh"

endmodule
