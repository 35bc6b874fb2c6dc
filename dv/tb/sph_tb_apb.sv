// APB4 driver for the register block
module sph_tb_apb
  import sph_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  junk_i,
    output logic [APB_ADDR_W-1:0] paddr_o,
    output logic                  psel_o,
    output logic                  penable_o,
    output logic                  pwrite_o,
    output logic [APB_DATA_W-1:0] pwdata_o,
    output logic [3:0]            pstrb_o,
    output logic [2:0]            pprot_o,
    input  logic                  pready_i,
    input  logic [APB_DATA_W-1:0] prdata_i,
    input  logic                  pslverr_i,
    input  logic                  irq_i
);

  // Idle for now
  assign paddr_o = '0;
  assign psel_o = 1'b0;
  assign penable_o = 1'b0;
  assign pwrite_o = 1'b0;
  assign pwdata_o = '0;
  assign pstrb_o = '0;
  assign pprot_o = '0;

endmodule
