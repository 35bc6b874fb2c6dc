// I/O master on the slice's AXI4 slave port
module sph_tb_io_master
  import sph_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  link_up_i,
    input  logic                  junk_i,
    output logic [IO_ID_W-1:0]    awid_o,
    output logic [AXI_ADDR_W-1:0] awaddr_o,
    output logic [7:0]            awlen_o,
    output logic [2:0]            awsize_o,
    output logic [1:0]            awburst_o,
    output logic                  awvalid_o,
    input  logic                  awready_i,
    output logic [AXI_DATA_W-1:0] wdata_o,
    output logic [AXI_STRB_W-1:0] wstrb_o,
    output logic                  wlast_o,
    output logic                  wvalid_o,
    input  logic                  wready_i,
    input  logic [IO_ID_W-1:0]    bid_i,
    input  logic [1:0]            bresp_i,
    input  logic                  bvalid_i,
    output logic                  bready_o,
    output logic [IO_ID_W-1:0]    arid_o,
    output logic [AXI_ADDR_W-1:0] araddr_o,
    output logic [7:0]            arlen_o,
    output logic [2:0]            arsize_o,
    output logic [1:0]            arburst_o,
    output logic                  arvalid_o,
    input  logic                  arready_i,
    input  logic [IO_ID_W-1:0]    rid_i,
    input  logic [AXI_DATA_W-1:0] rdata_i,
    input  logic [1:0]            rresp_i,
    input  logic                  rlast_i,
    input  logic                  rvalid_i,
    output logic                  rready_o
);

  // Idle, except that the reset probe offers junk
  assign awid_o = '0;
  assign awaddr_o = '0;
  assign awlen_o = 8'd1;
  assign awsize_o = 3'd5;
  assign awburst_o = 2'b01;
  assign awvalid_o = junk_i;
  assign wdata_o = '0;
  assign wstrb_o = '0;
  assign wlast_o = 1'b0;
  assign wvalid_o = junk_i;
  assign bready_o = 1'b1;
  assign arid_o = '0;
  assign araddr_o = '0;
  assign arlen_o = 8'd1;
  assign arsize_o = 3'd5;
  assign arburst_o = 2'b01;
  assign arvalid_o = junk_i;
  assign rready_o = 1'b1;

endmodule
