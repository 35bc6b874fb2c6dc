// AXI4 memory for the memory master testbench
module tb_mem_slave
  import sph_cfg_pkg::*;
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [  AXI_ID_W-1:0] awid_i,
    input  logic [AXI_ADDR_W-1:0] awaddr_i,
    input  logic [           7:0] awlen_i,
    input  logic [           2:0] awsize_i,
    input  logic [           1:0] awburst_i,
    input  logic                  awvalid_i,
    output logic                  awready_o,
    input  logic [AXI_DATA_W-1:0] wdata_i,
    input  logic [AXI_STRB_W-1:0] wstrb_i,
    input  logic                  wlast_i,
    input  logic                  wvalid_i,
    output logic                  wready_o,
    output logic [  AXI_ID_W-1:0] bid_o,
    output logic [           1:0] bresp_o,
    output logic                  bvalid_o,
    input  logic                  bready_i,
    input  logic [  AXI_ID_W-1:0] arid_i,
    input  logic [AXI_ADDR_W-1:0] araddr_i,
    input  logic [           7:0] arlen_i,
    input  logic [           2:0] arsize_i,
    input  logic [           1:0] arburst_i,
    input  logic                  arvalid_i,
    output logic                  arready_o,
    output logic [  AXI_ID_W-1:0] rid_o,
    output logic [AXI_DATA_W-1:0] rdata_o,
    output logic [           1:0] rresp_o,
    output logic                  rlast_o,
    output logic                  rvalid_o,
    input  logic                  rready_i
);

  typedef logic [2*AXI_DATA_W-1:0] line_data_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_addr_t          line;
    line_data_t          data;
    logic                error;
    longint              due;
    int                  beat;
  } read_t;

  typedef struct {
    logic [AXI_ID_W-1:0]     id;
    line_addr_t              line;
    int                      beat;
    line_data_t              data;
    logic [2*AXI_STRB_W-1:0] strobe;
  } write_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic                error;
    longint              due;
  } bresp_t;

  // Knobs, in percent and cycles
  int unsigned ar_ready_pct = 80;
  int unsigned aw_ready_pct = 80;
  int unsigned w_ready_pct = 80;
  int unsigned r_valid_pct = 80;
  int unsigned b_valid_pct = 80;
  int unsigned latency_min = 5;
  int unsigned latency_max = 60;
  int unsigned read_error_pct = 0;
  int unsigned write_error_pct = 0;
  int unsigned beat_gap_min = 0;
  int unsigned beat_gap_max = 0;
  bit hold_aw = 1'b0;
  bit hold_b = 1'b0;

  line_data_t mem[line_addr_t];
  read_t reads[$];
  write_t writes[$];
  bresp_t bresps[$];
  longint cycle;
  int errors;

  // Written lines, for the final comparison
  line_addr_t written[$];

  function automatic line_data_t initial_data(line_addr_t line);
    line_data_t data;
    for (int w = 0; w < 16; w++) begin
      data[w*32+:32] = {line[23:0], 8'(w)} ^ 32'h5a3c_0000;
    end
    return data;
  endfunction

  function automatic line_data_t peek(line_addr_t line);
    return mem.exists(line) ? mem[line] : initial_data(line);
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic void clear();
    mem.delete();
    reads.delete();
    writes.delete();
    bresps.delete();
    written.delete();
  endfunction

  // Address channel checks
  function automatic void check_burst(string name, logic [AXI_ADDR_W-1:0] addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst);
    if (addr[LINE_OFFSET_W-1:0] != '0 || len != 8'd1 || size != 3'd5 || burst != 2'b01) begin
      $error("%s burst malformed: addr %h len %0d size %0d burst %0d", name, addr, len, size,
             burst);
      errors++;
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arready_o <= 1'b0;
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      rvalid_o <= 1'b0;
      rid_o <= '0;
      rdata_o <= '0;
      rresp_o <= '0;
      rlast_o <= 1'b0;
      bvalid_o <= 1'b0;
      bid_o <= '0;
      bresp_o <= '0;
      reads.delete();
      writes.delete();
      bresps.delete();
      cycle = 0;
    end else begin
      cycle++;

      // AR
      if (arvalid_i && arready_o) begin
        automatic read_t read;
        check_burst("AR", araddr_i, arlen_i, arsize_i, arburst_i);
        read.id = arid_i;
        read.line = line_addr_t'(araddr_i >> LINE_OFFSET_W);
        read.data = peek(read.line);
        read.error = chance(read_error_pct);
        read.due = cycle + longint'($urandom_range(latency_max, latency_min));
        read.beat = 0;
        reads.push_back(read);
      end
      arready_o <= chance(ar_ready_pct);

      // R: any ready read may send its next beat, so IDs interleave
      if (rvalid_o && rready_i) begin
        rvalid_o <= 1'b0;
      end
      if (!rvalid_o || rready_i) begin
        automatic int candidates[$];
        for (int i = 0; i < reads.size(); i++) begin
          automatic bit older_same_id = 1'b0;
          for (int j = 0; j < i; j++) begin
            if (reads[j].id == reads[i].id) older_same_id = 1'b1;
          end
          if (!older_same_id && reads[i].due <= cycle) candidates.push_back(i);
        end
        if (candidates.size() != 0 && chance(r_valid_pct)) begin
          automatic int pick;
          pick = candidates[$urandom_range(candidates.size()-1)];
          rvalid_o <= 1'b1;
          rid_o <= reads[pick].id;
          rdata_o <= reads[pick].data[reads[pick].beat*AXI_DATA_W+:AXI_DATA_W];
          rresp_o <= reads[pick].error ? 2'b10 : 2'b00;
          rlast_o <= (reads[pick].beat == 1);
          if (reads[pick].beat == 1) begin
            reads.delete(pick);
          end else begin
            reads[pick].beat = 1;
            reads[pick].due  = cycle + 1 + longint'($urandom_range(beat_gap_max, beat_gap_min));
          end
        end
      end

      // AW and W; W is only taken once its AW is in
      if (awvalid_i && awready_o) begin
        automatic write_t write;
        check_burst("AW", awaddr_i, awlen_i, awsize_i, awburst_i);
        write.id = awid_i;
        write.line = line_addr_t'(awaddr_i >> LINE_OFFSET_W);
        write.beat = 0;
        write.data = '0;
        write.strobe = '0;
        writes.push_back(write);
      end
      awready_o <= !hold_aw && chance(aw_ready_pct);

      // A line is written whole at its last beat, so reads never see half a write
      if (wvalid_i && wready_o) begin
        automatic line_addr_t line;
        line = writes[0].line;
        for (int b = 0; b < AXI_STRB_W; b++) begin
          writes[0].strobe[writes[0].beat*AXI_STRB_W+b] = wstrb_i[b];
        end
        writes[0].data[writes[0].beat*AXI_DATA_W+:AXI_DATA_W] = wdata_i;
        if (writes[0].beat == 1) begin
          automatic line_data_t data;
          data = peek(line);
          for (int b = 0; b < 2 * AXI_STRB_W; b++) begin
            if (writes[0].strobe[b]) data[b*8+:8] = writes[0].data[b*8+:8];
          end
          mem[line] = data;
        end
        if (wlast_i != (writes[0].beat == 1)) begin
          $error("WLAST %0d on beat %0d", wlast_i, writes[0].beat);
          errors++;
        end
        if (writes[0].beat == 1) begin
          automatic bresp_t resp;
          resp.id = writes[0].id;
          resp.error = chance(write_error_pct);
          resp.due = cycle + longint'($urandom_range(latency_max, latency_min));
          bresps.push_back(resp);
          written.push_back(line);
          void'(writes.pop_front());
        end else begin
          writes[0].beat = 1;
        end
      end
      wready_o <= (writes.size() != 0) && chance(w_ready_pct);

      // B, in any order across IDs
      if (bvalid_o && bready_i) begin
        bvalid_o <= 1'b0;
      end
      if (!bvalid_o || bready_i) begin
        automatic int candidates[$];
        for (int i = 0; i < bresps.size(); i++) begin
          if (bresps[i].due <= cycle) candidates.push_back(i);
        end
        if (candidates.size() != 0 && !hold_b && chance(b_valid_pct)) begin
          automatic int pick;
          pick = candidates[$urandom_range(candidates.size()-1)];
          bvalid_o <= 1'b1;
          bid_o <= bresps[pick].id;
          bresp_o <= bresps[pick].error ? 2'b10 : 2'b00;
          bresps.delete(pick);
        end
      end
    end
  end

endmodule
