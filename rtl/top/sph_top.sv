// Home slice top level
module sph_top
  import sph_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic link_up_o,

    // Request link
    input  logic      req_valid_i,
    input  req_flit_t req_flit_i,
    output logic      req_credit_o,

    // Snoop link
    output logic      snp_valid_o,
    output snp_flit_t snp_flit_o,
    input  logic      snp_credit_i,

    // Response links
    input  logic          rsp_in_valid_i,
    input  rsp_in_flit_t  rsp_in_flit_i,
    output logic          rsp_in_credit_o,
    output logic          rsp_out_valid_o,
    output rsp_out_flit_t rsp_out_flit_o,
    input  logic          rsp_out_credit_i,

    // Data links
    input  logic          dat_in_valid_i,
    input  dat_in_flit_t  dat_in_flit_i,
    output logic          dat_in_credit_o,
    output logic          dat_out_valid_o,
    output dat_out_flit_t dat_out_flit_o,
    input  logic          dat_out_credit_i,

    // Memory, AXI4 master
    output logic [AXI_ID_W-1:0]   m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [7:0]            m_axi_awlen_o,
    output logic [2:0]            m_axi_awsize_o,
    output logic [1:0]            m_axi_awburst_o,
    output logic [3:0]            m_axi_awcache_o,
    output logic [2:0]            m_axi_awprot_o,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    input  logic [AXI_ID_W-1:0]   m_axi_bid_i,
    input  logic [1:0]            m_axi_bresp_i,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o,
    output logic [AXI_ID_W-1:0]   m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [7:0]            m_axi_arlen_o,
    output logic [2:0]            m_axi_arsize_o,
    output logic [1:0]            m_axi_arburst_o,
    output logic [3:0]            m_axi_arcache_o,
    output logic [2:0]            m_axi_arprot_o,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    input  logic [AXI_ID_W-1:0]   m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [1:0]            m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,

    // I/O masters, AXI4 slave
    input  logic [IO_ID_W-1:0]    s_axi_awid_i,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic [7:0]            s_axi_awlen_i,
    input  logic [2:0]            s_axi_awsize_i,
    input  logic [1:0]            s_axi_awburst_i,
    input  logic                  s_axi_awvalid_i,
    output logic                  s_axi_awready_o,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata_i,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb_i,
    input  logic                  s_axi_wlast_i,
    input  logic                  s_axi_wvalid_i,
    output logic                  s_axi_wready_o,
    output logic [IO_ID_W-1:0]    s_axi_bid_o,
    output logic [1:0]            s_axi_bresp_o,
    output logic                  s_axi_bvalid_o,
    input  logic                  s_axi_bready_i,
    input  logic [IO_ID_W-1:0]    s_axi_arid_i,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr_i,
    input  logic [7:0]            s_axi_arlen_i,
    input  logic [2:0]            s_axi_arsize_i,
    input  logic [1:0]            s_axi_arburst_i,
    input  logic                  s_axi_arvalid_i,
    output logic                  s_axi_arready_o,
    output logic [IO_ID_W-1:0]    s_axi_rid_o,
    output logic [AXI_DATA_W-1:0] s_axi_rdata_o,
    output logic [1:0]            s_axi_rresp_o,
    output logic                  s_axi_rlast_o,
    output logic                  s_axi_rvalid_o,
    input  logic                  s_axi_rready_i,

    // Registers, APB4
    input  logic [APB_ADDR_W-1:0] apb_paddr_i,
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [APB_DATA_W-1:0] apb_pwdata_i,
    input  logic [3:0]            apb_pstrb_i,
    input  logic [2:0]            apb_pprot_i,
    output logic                  apb_pready_o,
    output logic [APB_DATA_W-1:0] apb_prdata_o,
    output logic                  apb_pslverr_o,

    output logic irq_o
);

endmodule
