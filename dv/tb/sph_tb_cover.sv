// Test plan cover points, seen at the slice's ports
module sph_tb_cover
  import sph_cfg_pkg::*;
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic          req_valid_i,
    input req_flit_t     req_flit_i,
    input logic          snp_valid_o,
    input snp_flit_t     snp_flit_o,
    input logic          snp_credit_i,
    input logic          rsp_in_valid_i,
    input rsp_in_flit_t  rsp_in_flit_i,
    input logic          rsp_out_valid_o,
    input rsp_out_flit_t rsp_out_flit_o,
    input logic          dat_in_valid_i,
    input dat_in_flit_t  dat_in_flit_i,
    input logic          dat_out_valid_o,
    input dat_out_flit_t dat_out_flit_o,

    input logic [AXI_ID_W-1:0] m_axi_arid_o,
    input logic                m_axi_arvalid_o,
    input logic                m_axi_arready_i,
    input logic [AXI_ID_W-1:0] m_axi_rid_i,
    input logic                m_axi_rlast_i,
    input logic                m_axi_rvalid_i,
    input logic                m_axi_rready_o
);

  localparam int unsigned STARVED_CYCLES = 4;

  typedef struct {
    req_op_e    op;
    line_addr_t line;
  } open_request_t;

  // Open requests by agent and txn, slot snoops by target and home id
  open_request_t requests[int];
  line_addr_t    slot_snoops[int];
  line_addr_t    recover_snoops[int];
  int            forward_of_hid[int];
  int            recall_target[int];
  bit            read_open[2**AXI_ID_W];
  bit            read_forwarded[2**AXI_ID_W];

  int unsigned   snoop_credits;
  int unsigned   zero_credit_cycles;
  int unsigned   since_starved_credit;

  logic          spec_read_after_dirty_forward;
  logic          atomic_line_modified_elsewhere;
  logic          back_invalidation_races_upgrade;
  logic          recover_with_pending_writer;
  logic          snoop_credits_exhausted;

  function automatic int request_key(int agent, int txn);
    return agent * 1024 + txn;
  endfunction

  function automatic int snoop_key(int agent, int hid);
    return agent * 1024 + hid;
  endfunction

  function automatic bit is_writer(req_op_e op);
    return op inside {REQ_FETCH_OWNED, REQ_UPGRADE, REQ_ATOMIC};
  endfunction

  function automatic bit open_upgrade(int agent, line_addr_t line);
    foreach (requests[key]) begin
      if (key / 1024 == agent && requests[key].op == REQ_UPGRADE && requests[key].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit open_writer_besides(int agent, line_addr_t line);
    foreach (requests[key]) begin
      if (key / 1024 != agent && is_writer(requests[key].op) && requests[key].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit recover_open(line_addr_t line);
    foreach (recover_snoops[key]) begin
      if (recover_snoops[key] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit slot_snoop_open(int agent, line_addr_t line);
    foreach (slot_snoops[key]) begin
      if (key / 1024 == agent && slot_snoops[key] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requests.delete();
      slot_snoops.delete();
      recover_snoops.delete();
      forward_of_hid.delete();
      recall_target.delete();
      read_open <= '{default: 1'b0};
      read_forwarded <= '{default: 1'b0};
      snoop_credits <= 0;
      zero_credit_cycles <= 0;
      since_starved_credit <= 2;
      spec_read_after_dirty_forward <= 1'b0;
      atomic_line_modified_elsewhere <= 1'b0;
      back_invalidation_races_upgrade <= 1'b0;
      recover_with_pending_writer <= 1'b0;
      snoop_credits_exhausted <= 1'b0;
    end else begin
      spec_read_after_dirty_forward <= 1'b0;
      atomic_line_modified_elsewhere <= 1'b0;
      back_invalidation_races_upgrade <= 1'b0;
      recover_with_pending_writer <= 1'b0;
      snoop_credits_exhausted <= 1'b0;

      // Requests
      if (req_valid_i && req_flit_i.op != REQ_DROP) begin
        if (req_flit_i.op == REQ_UPGRADE && slot_snoop_open(int'(req_flit_i.src), req_flit_i.line)) begin
          back_invalidation_races_upgrade <= 1'b1;
        end
        if (is_writer(req_flit_i.op) && recover_open(req_flit_i.line)) recover_with_pending_writer <= 1'b1;
        requests[request_key(int'(req_flit_i.src), int'(req_flit_i.txn))] = '{req_flit_i.op, req_flit_i.line};
      end

      // Snoops
      if (snp_valid_o) begin
        if (hid_is_slot(snp_flit_o.hid)) begin
          if (open_upgrade(int'(snp_flit_o.dst), snp_flit_o.line)) back_invalidation_races_upgrade <= 1'b1;
          slot_snoops[snoop_key(int'(snp_flit_o.dst), int'(snp_flit_o.hid))] = snp_flit_o.line;
        end else begin
          if (snp_flit_o.op inside {SNP_FWD_SHARED, SNP_FWD_OWNED}) begin
            forward_of_hid[int'(snp_flit_o.hid)] =
                request_key(int'(snp_flit_o.requester), int'(snp_flit_o.requester_txn));
          end
          if (snp_flit_o.op == SNP_RECALL && snp_flit_o.dst != snp_flit_o.requester &&
              requests.exists(request_key(int'(snp_flit_o.requester), int'(snp_flit_o.requester_txn))) &&
              requests[request_key(int'(snp_flit_o.requester), int'(snp_flit_o.requester_txn))].op == REQ_ATOMIC) begin
            recall_target[int'(snp_flit_o.hid)] = int'(snp_flit_o.dst);
          end
          if (snp_flit_o.op == SNP_RECOVER) begin
            if (open_writer_besides(int'(snp_flit_o.requester), snp_flit_o.line)) recover_with_pending_writer <= 1'b1;
            recover_snoops[snoop_key(int'(snp_flit_o.dst), int'(snp_flit_o.hid))] = snp_flit_o.line;
          end
        end
      end

      // Answers
      if (rsp_in_valid_i) begin
        slot_snoops.delete(snoop_key(int'(rsp_in_flit_i.src), int'(rsp_in_flit_i.hid)));
        recover_snoops.delete(snoop_key(int'(rsp_in_flit_i.src), int'(rsp_in_flit_i.hid)));
        if (rsp_in_flit_i.op == RIN_FWD_DONE && forward_of_hid.exists(int'(rsp_in_flit_i.hid))) begin
          requests.delete(forward_of_hid[int'(rsp_in_flit_i.hid)]);
          forward_of_hid.delete(int'(rsp_in_flit_i.hid));
          if (hid_is_tracker(rsp_in_flit_i.hid) && rsp_in_flit_i.state == ST_O &&
              read_open[AXI_ID_W'(rsp_in_flit_i.hid)]) begin
            read_forwarded[AXI_ID_W'(rsp_in_flit_i.hid)] <= 1'b1;
          end
        end
      end
      if (dat_in_valid_i && dat_in_flit_i.op == DIN_SNOOP_DATA && !dat_in_flit_i.beat) begin
        slot_snoops.delete(snoop_key(int'(dat_in_flit_i.src), int'(dat_in_flit_i.hid)));
        recover_snoops.delete(snoop_key(int'(dat_in_flit_i.src), int'(dat_in_flit_i.hid)));
        if (recall_target.exists(int'(dat_in_flit_i.hid)) &&
            recall_target[int'(dat_in_flit_i.hid)] == int'(dat_in_flit_i.src)) begin
          if (dat_in_flit_i.state == ST_M) atomic_line_modified_elsewhere <= 1'b1;
          recall_target.delete(int'(dat_in_flit_i.hid));
        end
      end

      // Completions and retries
      if (rsp_out_valid_o && rsp_out_flit_o.op inside {ROUT_UPGRADED, ROUT_RETRY}) begin
        requests.delete(request_key(int'(rsp_out_flit_o.dst), int'(rsp_out_flit_o.txn)));
      end
      if (dat_out_valid_o && dat_out_flit_o.beat) begin
        requests.delete(request_key(int'(dat_out_flit_o.dst), int'(dat_out_flit_o.txn)));
      end

      // Memory reads
      if (m_axi_arvalid_o && m_axi_arready_i) begin
        read_open[m_axi_arid_o] <= 1'b1;
        read_forwarded[m_axi_arid_o] <= 1'b0;
      end
      if (m_axi_rvalid_i && m_axi_rready_o && m_axi_rlast_i) begin
        if (read_forwarded[m_axi_rid_i]) spec_read_after_dirty_forward <= 1'b1;
        read_open[m_axi_rid_i] <= 1'b0;
        read_forwarded[m_axi_rid_i] <= 1'b0;
      end

      // A snoop that leaves in the first cycle after a credit returns to a link
      // that sat at zero credits was waiting for that credit
      snoop_credits <= snoop_credits + int'(snp_credit_i) - int'(snp_valid_o);
      zero_credit_cycles <= (snoop_credits == 0) ? zero_credit_cycles + 1 : 0;
      if (snp_credit_i && snoop_credits == 0 && zero_credit_cycles >= STARVED_CYCLES) begin
        since_starved_credit <= 0;
      end else if (since_starved_credit < 2) begin
        since_starved_credit <= since_starved_credit + 1;
      end
      if (snp_valid_o && since_starved_credit == 0) snoop_credits_exhausted <= 1'b1;
    end
  end

  spec_read_after_dirty_forward_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      spec_read_after_dirty_forward);
  atomic_line_modified_elsewhere_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      atomic_line_modified_elsewhere);
  back_invalidation_races_upgrade_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      back_invalidation_races_upgrade);
  recover_with_pending_writer_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      recover_with_pending_writer);
  snoop_credits_exhausted_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      snoop_credits_exhausted);

endmodule

bind sph_top sph_tb_cover u_cover (.*);
