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

  // An access waits this long for PREADY before the driver gives up
  localparam int unsigned WAIT_LIMIT = 64;

  typedef enum int {
    PHASE_IDLE,
    PHASE_ACCESS
  } phase_e;

  typedef struct {
    bit                    write;
    logic [APB_ADDR_W-1:0] address;
    logic [31:0]           wdata;
    logic [3:0]            strobe;
    logic [2:0]            prot;
  } request_t;

  // One sequencer owns the bus. A task posts a request, whose setup phase is
  // driven at once from the request, and the sequencer runs the access phase.
  phase_e      phase;
  request_t    request;
  request_t    current;
  // The posting task and the bus process count requests in variables of their
  // own, because the simulator refuses a variable written both blocking and
  // non-blocking once the task is called from a class.
  int unsigned requests_posted;
  int unsigned requests_taken;
  logic        request_valid;
  bit          result_valid;
  logic [31:0] result_data;
  bit          result_error;
  bit          result_completed;
  int unsigned waits;
  bit          probe_active;

  bit          busy;
  int unsigned transfers;
  int unsigned aborted;
  int unsigned last_waits;
  int unsigned max_waits;

  // Read of ID offered in the first cycle after each reset (junk_i)
  bit          probe_enable;
  int unsigned probes;
  int unsigned probe_waits;
  logic [31:0] probe_data;
  bit          probe_error;
  bit          probe_aborted;

  // An access held on the bus while the slice is in reset
  bit                    offer_on;
  logic [APB_ADDR_W-1:0] offer_address;

  initial begin
    phase = PHASE_IDLE;
    requests_posted = 0;
    requests_taken = 0;
    result_valid = 1'b0;
    probe_active = 1'b0;
    busy = 1'b0;
    transfers = 0;
    aborted = 0;
    last_waits = 0;
    max_waits = 0;
    probe_enable = 1'b1;
    probes = 0;
    probe_waits = 0;
    probe_data = '0;
    probe_error = 1'b0;
    probe_aborted = 1'b0;
    offer_on = 1'b0;
    offer_address = '0;
    request = '{write: 1'b0, address: '0, wdata: '0, strobe: '0, prot: '0};
    current = request;
  end

  function automatic bit in_setup();
    return rst_ni === 1'b1 && phase == PHASE_IDLE && request_valid;
  endfunction

  function automatic bit in_access();
    return phase == PHASE_ACCESS;
  endfunction

  assign request_valid = requests_posted != requests_taken;

  always_comb begin
    paddr_o = current.address;
    psel_o = phase == PHASE_ACCESS;
    penable_o = phase == PHASE_ACCESS;
    pwrite_o = current.write;
    pwdata_o = current.write ? current.wdata : '0;
    pstrb_o = current.write ? current.strobe : '0;
    pprot_o = current.prot;
    if (phase == PHASE_IDLE && rst_ni === 1'b1) begin
      if (request_valid) begin
        psel_o = 1'b1;
        paddr_o = request.address;
        pwrite_o = request.write;
        pwdata_o = request.write ? request.wdata : '0;
        pstrb_o = request.write ? request.strobe : '0;
        pprot_o = request.prot;
      end else if (junk_i && probe_enable) begin
        psel_o = 1'b1;
        paddr_o = '0;
        pwrite_o = 1'b0;
        pwdata_o = '0;
        pstrb_o = '0;
        pprot_o = '0;
      end
    end
    if (offer_on) begin
      psel_o = 1'b1;
      penable_o = 1'b1;
      paddr_o = offer_address;
      pwrite_o = 1'b0;
      pstrb_o = '0;
    end
  end

  function automatic void deliver(logic [31:0] data, bit error, bit completed);
    if (!completed) aborted++;
    transfers++;
    last_waits = waits;
    if (waits > max_waits) max_waits = waits;
    if (probe_active) begin
      probes++;
      probe_data = data;
      probe_error = error;
      probe_waits = waits;
      probe_aborted = !completed;
      probe_active = 1'b0;
    end else begin
      result_data = data;
      result_error = error;
      result_completed = completed;
      result_valid = 1'b1;
    end
  endfunction

  // Bus state changes after the edge, as from a flop
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (phase == PHASE_ACCESS) deliver('0, 1'b0, 1'b0);
      if (request_valid) deliver('0, 1'b0, 1'b0);
      requests_taken <= requests_posted;
      phase <= PHASE_IDLE;
    end else begin
      unique case (phase)
        PHASE_IDLE: begin
          if (request_valid) begin
            current <= request;
            requests_taken <= requests_taken + 1;
            probe_active = 1'b0;
            waits = 0;
            phase <= PHASE_ACCESS;
          end else if (junk_i && probe_enable) begin
            current <= '{write: 1'b0, address: '0, wdata: '0, strobe: '0, prot: '0};
            probe_active = 1'b1;
            waits = 0;
            phase <= PHASE_ACCESS;
          end
        end
        default: begin
          if (pready_i === 1'b1) begin
            phase <= PHASE_IDLE;
            deliver(prdata_i, pslverr_i, 1'b1);
          end else begin
            waits++;
            if (waits > WAIT_LIMIT) begin
              $error("apb: no PREADY for %0d cycles at address 0x%03h", waits, current.address);
              phase <= PHASE_IDLE;
              deliver('0, 1'b0, 1'b0);
            end
          end
        end
      endcase
    end
  end

  // One transfer, returning once its access phase ends or reset cuts it off
  task automatic transfer(input bit write, input logic [APB_ADDR_W-1:0] address, input logic [31:0] wdata,
                          input logic [3:0] strobe, input logic [2:0] prot, output logic [31:0] rdata,
                          output bit error, output bit completed);
    while (busy) @(posedge clk_i);
    busy = 1'b1;
    if (rst_ni !== 1'b1) begin
      rdata = '0;
      error = 1'b0;
      completed = 1'b0;
      aborted++;
      busy = 1'b0;
      return;
    end
    // Posted just after the edge, so the setup phase is sampled at the next one
    #1;
    request = '{write: write, address: address, wdata: wdata, strobe: strobe, prot: prot};
    result_valid = 1'b0;
    requests_posted++;
    wait (result_valid);
    rdata = result_data;
    error = result_error;
    completed = result_completed;
    busy = 1'b0;
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] address, output logic [31:0] data, output bit error,
                      input logic [2:0] prot = 3'b000);
    bit completed;
    transfer(1'b0, address, '0, 4'b0000, prot, data, error, completed);
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] address, input logic [31:0] data, output bit error,
                       input logic [3:0] strobe = 4'b1111, input logic [2:0] prot = 3'b000);
    logic [31:0] ignored;
    bit completed;
    transfer(1'b1, address, data, strobe, prot, ignored, error, completed);
  endtask

  // Access offered while the reset is asserted: it must not complete
  task automatic offer_in_reset(input logic [APB_ADDR_W-1:0] address, input int unsigned cycles);
    while (busy) @(posedge clk_i);
    busy = 1'b1;
    #1;
    offer_address = address;
    offer_on = 1'b1;
    repeat (cycles) begin
      @(posedge clk_i);
      if (rst_ni === 1'b0 && pready_i !== 1'b0) begin
        $error("apb: PREADY high while the slice is in reset");
      end
    end
    #1;
    offer_on = 1'b0;
    busy = 1'b0;
  endtask

  // Nothing unknown out of reset, and the interrupt low in reset
  int unsigned reset_edges = 0;

  always @(posedge clk_i) begin
    reset_edges <= (rst_ni === 1'b0) ? reset_edges + 1 : 0;
    if (rst_ni === 1'b0 && reset_edges >= 2 && irq_i !== 1'b0) $error("apb: interrupt not low in reset");
    if (rst_ni === 1'b1 && $isunknown({pready_i, irq_i})) begin
      $error("apb: unknown PREADY or interrupt out of reset");
    end
    if (rst_ni === 1'b1 && psel_o && penable_o && pready_i === 1'b1 && $isunknown({pslverr_i, prdata_i})) begin
      $error("apb: unknown read data or PSLVERR at address 0x%03h", paddr_o);
    end
  end

endmodule
