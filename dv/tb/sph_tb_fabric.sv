// Unordered packet fabric between the agents and the home's links
module sph_tb_fabric
  import sph_pkg::*;
  import sph_tb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,
    input logic junk_i,

    // Home links
    output logic          req_valid_o,
    output req_flit_t     req_flit_o,
    input  logic          req_credit_i,
    input  logic          snp_valid_i,
    input  snp_flit_t     snp_flit_i,
    output logic          snp_credit_o,
    output logic          rsp_in_valid_o,
    output rsp_in_flit_t  rsp_in_flit_o,
    input  logic          rsp_in_credit_i,
    input  logic          rsp_out_valid_i,
    input  rsp_out_flit_t rsp_out_flit_i,
    output logic          rsp_out_credit_o,
    output logic          dat_in_valid_o,
    output dat_in_flit_t  dat_in_flit_o,
    input  logic          dat_in_credit_i,
    input  logic          dat_out_valid_i,
    input  dat_out_flit_t dat_out_flit_i,
    output logic          dat_out_credit_o,

    // Agent ports
    input  logic          [NUM_PORTS-1:0] agent_req_valid_i,
    input  req_flit_t     [NUM_PORTS-1:0] agent_req_flit_i,
    output logic          [NUM_PORTS-1:0] agent_req_ready_o,
    input  logic          [NUM_PORTS-1:0] agent_rsp_valid_i,
    input  rsp_in_flit_t  [NUM_PORTS-1:0] agent_rsp_flit_i,
    output logic          [NUM_PORTS-1:0] agent_rsp_ready_o,
    input  logic          [NUM_PORTS-1:0] agent_dat_valid_i,
    input  dat_in_flit_t  [NUM_PORTS-1:0] agent_dat_flit_i,
    output logic          [NUM_PORTS-1:0] agent_dat_ready_o,
    input  logic          [NUM_PORTS-1:0] agent_fwd_valid_i,
    input  dat_out_flit_t [NUM_PORTS-1:0] agent_fwd_flit_i,
    output logic          [NUM_PORTS-1:0] agent_fwd_ready_o,
    output logic          [NUM_PORTS-1:0] agent_snp_valid_o,
    output snp_flit_t     [NUM_PORTS-1:0] agent_snp_flit_o,
    output logic          [NUM_PORTS-1:0] agent_rsp_valid_o,
    output rsp_out_flit_t [NUM_PORTS-1:0] agent_rsp_flit_o,
    output logic          [NUM_PORTS-1:0] agent_dat_valid_o,
    output dat_out_flit_t [NUM_PORTS-1:0] agent_dat_flit_o
);

  localparam int MAX_OPS = 8;
  localparam int unsigned MAX_CREDITS = 31;
  localparam int CREDIT_DEADLINE = 17;
  localparam longint JUNK_LINE = 64'h3ff_ffff_0000;

  fabric_knobs_t knobs = fabric_default_knobs();

  packet_t pool[NUM_CHANNELS][$];
  bit credit_withheld[NUM_CHANNELS];
  bit hold_agent[NUM_CHANNELS][NUM_PORTS];
  bit hold_opcode[NUM_CHANNELS][MAX_OPS];
  int unsigned extra_delay[NUM_CHANNELS][MAX_OPS];
  longint cycle;
  int unsigned packets_moved[NUM_CHANNELS];

  // Partially received data packets
  bit            agent_dat_half[NUM_PORTS];
  dat_in_flit_t  agent_dat_beat0[NUM_PORTS];
  bit            agent_fwd_half[NUM_PORTS];
  dat_out_flit_t agent_fwd_beat0[NUM_PORTS];
  bit            home_dat_half;
  dat_out_flit_t home_dat_beat0;

  // Beat 1 still to send
  bit            home_beat1_pending;
  longint        home_beat1_due;

  // Test hook: idle cycles between the two beats of every packet to the home,
  // in place of the random gaps
  int unsigned   home_beat_gap = 0;
  dat_in_flit_t  home_beat1;
  bit            agent_beat1_pending[NUM_PORTS];
  dat_out_flit_t agent_beat1[NUM_PORTS];

  // Credits held toward the home's inbound links, and handed to it for outbound ones
  int req_credits;
  int rsp_in_credits;
  int dat_in_credits;
  int snp_given;
  int rsp_out_given;
  int dat_out_given;
  bit link_up_q;
  int link_up_cycles;
  int req_credits_total;
  int rsp_in_credits_total;
  int dat_in_credits_total;

  logic      req_valid_q;
  req_flit_t req_flit_q;
  logic      rsp_in_valid_q;
  rsp_in_flit_t rsp_in_flit_q;
  logic      dat_in_valid_q;
  dat_in_flit_t dat_in_flit_q;

  // Test hooks
  // A partner's outbound buffer holds 1 to 31 flits, at least 2 on the data link
  function automatic int unsigned clamp_limit(int unsigned limit, int unsigned low);
    if (limit < low) return low;
    if (limit > MAX_CREDITS) return MAX_CREDITS;
    return limit;
  endfunction

  function automatic void configure(fabric_knobs_t new_knobs);
    knobs = new_knobs;
    knobs.snp_credit_limit = clamp_limit(knobs.snp_credit_limit, 1);
    knobs.rsp_credit_limit = clamp_limit(knobs.rsp_credit_limit, 1);
    knobs.dat_credit_limit = clamp_limit(knobs.dat_credit_limit, 2);
  endfunction

  function automatic void set_delay(channel_e channel, int unsigned low, int unsigned high);
    knobs.delay_min[channel] = (low < 1) ? 1 : low;
    knobs.delay_max[channel] = (high < knobs.delay_min[channel]) ? knobs.delay_min[channel] : high;
  endfunction

  function automatic void hold(channel_e channel, int agent);
    hold_agent[channel][agent] = 1'b1;
  endfunction

  function automatic void release_hold(channel_e channel, int agent);
    hold_agent[channel][agent] = 1'b0;
  endfunction

  function automatic void hold_op(channel_e channel, int op);
    hold_opcode[channel][op] = 1'b1;
  endfunction

  function automatic void release_op(channel_e channel, int op);
    hold_opcode[channel][op] = 1'b0;
  endfunction

  function automatic void delay_op(channel_e channel, int op, int unsigned cycles);
    extra_delay[channel][op] = cycles;
  endfunction

  // Outbound credits stop while withheld, as from a partner whose buffers are full
  function automatic void withhold_credits(channel_e channel, bit enable);
    credit_withheld[channel] = enable;
  endfunction

  function automatic void clear_hooks();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      credit_withheld[c] = 1'b0;
      for (int a = 0; a < NUM_PORTS; a++) hold_agent[c][a] = 1'b0;
      for (int o = 0; o < MAX_OPS; o++) begin
        hold_opcode[c][o] = 1'b0;
        extra_delay[c][o] = 0;
      end
    end
  endfunction

  // Packets in the fabric, agent and line -1 match any
  function automatic int pending(channel_e channel, int agent = -1, longint line = -1,
                                 int op = -1);
    int count = 0;
    foreach (pool[channel][i]) begin
      if ((agent < 0 || pool[channel][i].src == agent || pool[channel][i].dst == agent) &&
          (line < 0 || pool[channel][i].line == line) && (op < 0 || pool[channel][i].op == op)) begin
        count++;
      end
    end
    return count;
  endfunction

  // First snoop in the fabric from a back-invalidation slot, or 0 when there is none
  function automatic bit slot_snoop(output int dst, output longint line, output int op);
    foreach (pool[CH_SNP][i]) begin
      if (hid_is_slot(pool[CH_SNP][i].snp.hid)) begin
        dst = pool[CH_SNP][i].dst;
        line = pool[CH_SNP][i].line;
        op = pool[CH_SNP][i].op;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit empty();
    int partial = 0;
    for (int a = 0; a < NUM_PORTS; a++) begin
      partial += int'(agent_dat_half[a]) + int'(agent_fwd_half[a]) + int'(agent_beat1_pending[a]);
    end
    partial += int'(home_dat_half) + int'(home_beat1_pending);
    for (int c = 0; c < NUM_CHANNELS; c++) partial += pool[c].size();
    return partial == 0;
  endfunction

  function automatic bit inbound_credits_home_full();
    return req_credits == int'(REQ_LINK_DEPTH) && rsp_in_credits == int'(RSP_LINK_DEPTH) &&
        dat_in_credits == int'(DAT_LINK_DEPTH);
  endfunction

  function automatic string credit_text();
    return $sformatf("request %0d/%0d, response %0d/%0d, data %0d/%0d", req_credits,
                     REQ_LINK_DEPTH, rsp_in_credits, RSP_LINK_DEPTH, dat_in_credits,
                     DAT_LINK_DEPTH);
  endfunction

  // Packet bookkeeping
  function automatic bit is_held(channel_e channel, int src, int dst, int op);
    if (hold_opcode[channel][op]) return 1'b1;
    if (src >= 0 && src < int'(NUM_PORTS) && hold_agent[channel][src]) return 1'b1;
    if (dst >= 0 && dst < int'(NUM_PORTS) && hold_agent[channel][dst]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit eligible(channel_e channel, int index);
    return pool[channel][index].due <= cycle &&
        !is_held(channel, pool[channel][index].src, pool[channel][index].dst, pool[channel][index].op);
  endfunction

  function automatic void push(inout packet_t packet);
    int unsigned delay;
    delay = urange(knobs.delay_min[packet.channel], knobs.delay_max[packet.channel]);
    if (delay < 1) delay = 1;
    delay += extra_delay[packet.channel][packet.op];
    packet.due = cycle - 1 + longint'(delay);
    pool[packet.channel].push_back(packet);
    packets_moved[packet.channel]++;
  endfunction

  function automatic packet_t blank(channel_e channel, int src, int dst, int op, longint line);
    packet_t packet;
    packet.req = '0;
    packet.rsp_in = '0;
    packet.dat_in[0] = '0;
    packet.dat_in[1] = '0;
    packet.snp = '0;
    packet.rsp_out = '0;
    packet.dat_out[0] = '0;
    packet.dat_out[1] = '0;
    packet.due = 0;
    packet.channel = channel;
    packet.src = src;
    packet.dst = dst;
    packet.op = op;
    packet.line = line;
    return packet;
  endfunction

  // Random eligible packet of one channel, or -1
  function automatic int pick_any(channel_e channel);
    int chosen = -1;
    int seen = 0;
    foreach (pool[channel][i]) begin
      if (eligible(channel, i)) begin
        seen++;
        if (($urandom % seen) == 0) chosen = i;
      end
    end
    return chosen;
  endfunction

  // A packet held back by a per-opcode delay has left the endpoint buffer and
  // holds none of the home's credits. Counting it would let a test that slows
  // one message stall every other message on the link.
  function automatic int occupancy(channel_e channel);
    int flits = 0;
    foreach (pool[channel][i]) flits += int'(extra_delay[channel][pool[channel][i].op] == 0);
    if (channel == CH_DAT_OUT) begin
      flits = 2 * flits + int'(home_dat_half);
      for (int a = 0; a < NUM_PORTS; a++) begin
        if (agent_beat1_pending[a] && agent_beat1[a].op != DOUT_FORWARD) flits++;
      end
    end
    return flits;
  endfunction

  function automatic void reset_state();
    for (int c = 0; c < NUM_CHANNELS; c++) pool[c].delete();
    for (int a = 0; a < NUM_PORTS; a++) begin
      agent_dat_half[a] = 1'b0;
      agent_fwd_half[a] = 1'b0;
      agent_beat1_pending[a] = 1'b0;
    end
    home_dat_half = 1'b0;
    home_beat1_pending = 1'b0;
    req_credits = 0;
    rsp_in_credits = 0;
    dat_in_credits = 0;
    snp_given = 0;
    rsp_out_given = 0;
    dat_out_given = 0;
    link_up_q = 1'b0;
    link_up_cycles = 0;
    req_credits_total = 0;
    rsp_in_credits_total = 0;
    dat_in_credits_total = 0;
  endfunction

  initial begin
    clear_hooks();
    reset_state();
    cycle = 0;
  end

  // Outbound flits from the home, each spending a credit handed out before its cycle
  task automatic take_credit(inout int given, input channel_e channel);
    if (given <= 0) begin
      $error("fabric: home sent a %s flit without a credit", channel_name(channel));
    end
    given--;
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_state();
      req_valid_q <= 1'b0;
      rsp_in_valid_q <= 1'b0;
      dat_in_valid_q <= 1'b0;
      snp_credit_o <= 1'b0;
      rsp_out_credit_o <= 1'b0;
      dat_out_credit_o <= 1'b0;
      agent_req_ready_o <= '0;
      agent_rsp_ready_o <= '0;
      agent_dat_ready_o <= '0;
      agent_fwd_ready_o <= '0;
      agent_snp_valid_o <= '0;
      agent_rsp_valid_o <= '0;
      agent_dat_valid_o <= '0;
    end else begin
      packet_t packet;
      int chosen;
      int picked_snp[NUM_PORTS];
      int picked_rsp[NUM_PORTS];
      int picked_dat[NUM_PORTS];
      channel_e picked_dat_channel[NUM_PORTS];
      int seen_snp[NUM_PORTS];
      int seen_rsp[NUM_PORTS];
      int seen_dat[NUM_PORTS];
      int delete_list[$];
      int d;
      bit beat_now;

      cycle++;

      // Link state seen during the last cycle
      if (!link_up_i) begin
        if (snp_valid_i || rsp_out_valid_i || dat_out_valid_i) begin
          $error("fabric: home sent a flit while link-up was low");
        end
        if (req_credit_i || rsp_in_credit_i || dat_in_credit_i) begin
          $error("fabric: home returned a credit while link-up was low");
        end
      end

      // Snoops from the home
      if (snp_valid_i) begin
        take_credit(snp_given, CH_SNP);
        if (int'(snp_flit_i.dst) >= int'(NUM_PORTS)) $error("fabric: snoop to agent %0d", snp_flit_i.dst);
        packet = blank(CH_SNP, -1, int'(snp_flit_i.dst), int'(snp_flit_i.op), longint'(snp_flit_i.line));
        packet.snp = snp_flit_i;
        push(packet);
      end

      // Responses from the home
      if (rsp_out_valid_i) begin
        take_credit(rsp_out_given, CH_RSP_OUT);
        if (int'(rsp_out_flit_i.dst) >= int'(NUM_PORTS)) begin
          $error("fabric: response to agent %0d", rsp_out_flit_i.dst);
        end
        packet = blank(CH_RSP_OUT, -1, int'(rsp_out_flit_i.dst), int'(rsp_out_flit_i.op),
                       longint'(rsp_out_flit_i.line));
        packet.rsp_out = rsp_out_flit_i;
        push(packet);
      end

      // Data from the home, beat 0 then beat 1 in the next cycle
      if (home_dat_half && !dat_out_valid_i) begin
        $error("fabric: home data packet to agent %0d line 0x%0h split", home_dat_beat0.dst,
               home_dat_beat0.line);
        home_dat_half = 1'b0;
      end
      if (dat_out_valid_i) begin
        if (!home_dat_half && dat_out_given < 2) begin
          $error("fabric: home started a data packet with %0d credit(s)", dat_out_given);
        end
        take_credit(dat_out_given, CH_DAT_OUT);
        if (!home_dat_half) begin
          if (dat_out_flit_i.beat != 1'b0) $error("fabric: home data packet starts with beat 1");
          home_dat_half = 1'b1;
          home_dat_beat0 = dat_out_flit_i;
        end else begin
          if (dat_out_flit_i.beat != 1'b1 || dat_out_flit_i.dst != home_dat_beat0.dst ||
              dat_out_flit_i.txn != home_dat_beat0.txn || dat_out_flit_i.line != home_dat_beat0.line ||
              dat_out_flit_i.op != home_dat_beat0.op) begin
            $error("fabric: home data beat 1 does not match its beat 0");
          end
          home_dat_half = 1'b0;
          packet = blank(CH_DAT_OUT, -1, int'(home_dat_beat0.dst), int'(home_dat_beat0.op),
                         longint'(home_dat_beat0.line));
          packet.dat_out[0] = home_dat_beat0;
          packet.dat_out[1] = dat_out_flit_i;
          if (int'(packet.dst) >= int'(NUM_PORTS)) $error("fabric: data to agent %0d", packet.dst);
          push(packet);
        end
      end

      // Credits handed to the home during the last cycle
      snp_given += int'(snp_credit_o);
      rsp_out_given += int'(rsp_out_credit_o);
      dat_out_given += int'(dat_out_credit_o);

      // Credits returned by the home
      req_credits += int'(req_credit_i);
      rsp_in_credits += int'(rsp_in_credit_i);
      dat_in_credits += int'(dat_in_credit_i);
      req_credits_total += int'(req_credit_i);
      rsp_in_credits_total += int'(rsp_in_credit_i);
      dat_in_credits_total += int'(dat_in_credit_i);
      if (link_up_i) link_up_cycles++;
      if (link_up_cycles == CREDIT_DEADLINE &&
          (req_credits_total < int'(REQ_LINK_DEPTH) || rsp_in_credits_total < int'(RSP_LINK_DEPTH) ||
           dat_in_credits_total < int'(DAT_LINK_DEPTH))) begin
        $error("fabric: initial credits not all returned 16 cycles after link-up (%0d, %0d, %0d)",
               req_credits_total, rsp_in_credits_total, dat_in_credits_total);
      end
      if (req_credits > int'(REQ_LINK_DEPTH) || rsp_in_credits > int'(RSP_LINK_DEPTH) ||
          dat_in_credits + int'(home_beat1_pending) > int'(DAT_LINK_DEPTH)) begin
        $error("fabric: home returned more credits than its buffers hold (%s)", credit_text());
      end

      // Agent flits accepted in the last cycle
      for (int a = 0; a < NUM_PORTS; a++) begin
        if (agent_req_valid_i[a] && agent_req_ready_o[a]) begin
          if (int'(agent_req_flit_i[a].src) != a) $error("fabric: agent %0d request with src %0d", a, agent_req_flit_i[a].src);
          packet = blank(CH_REQ, a, -1, int'(agent_req_flit_i[a].op), longint'(agent_req_flit_i[a].line));
          packet.req = agent_req_flit_i[a];
          push(packet);
        end
        if (agent_rsp_valid_i[a] && agent_rsp_ready_o[a]) begin
          if (int'(agent_rsp_flit_i[a].src) != a) $error("fabric: agent %0d response with src %0d", a, agent_rsp_flit_i[a].src);
          packet = blank(CH_RSP_IN, a, -1, int'(agent_rsp_flit_i[a].op), -1);
          packet.rsp_in = agent_rsp_flit_i[a];
          push(packet);
        end
        if (agent_dat_valid_i[a] && agent_dat_ready_o[a]) begin
          if (!agent_dat_half[a]) begin
            if (agent_dat_flit_i[a].beat != 1'b0) $error("fabric: agent %0d data starts with beat 1", a);
            agent_dat_half[a] = 1'b1;
            agent_dat_beat0[a] = agent_dat_flit_i[a];
          end else begin
            if (agent_dat_flit_i[a].beat != 1'b1 || agent_dat_flit_i[a].line != agent_dat_beat0[a].line) begin
              $error("fabric: agent %0d data beat 1 does not match its beat 0", a);
            end
            agent_dat_half[a] = 1'b0;
            packet = blank(CH_DAT_IN, a, -1, int'(agent_dat_beat0[a].op), longint'(agent_dat_beat0[a].line));
            packet.dat_in[0] = agent_dat_beat0[a];
            packet.dat_in[1] = agent_dat_flit_i[a];
            push(packet);
          end
        end
        if (agent_fwd_valid_i[a] && agent_fwd_ready_o[a]) begin
          if (!agent_fwd_half[a]) begin
            if (agent_fwd_flit_i[a].beat != 1'b0) $error("fabric: agent %0d forward starts with beat 1", a);
            agent_fwd_half[a] = 1'b1;
            agent_fwd_beat0[a] = agent_fwd_flit_i[a];
          end else begin
            if (agent_fwd_flit_i[a].beat != 1'b1 || agent_fwd_flit_i[a].line != agent_fwd_beat0[a].line) begin
              $error("fabric: agent %0d forward beat 1 does not match its beat 0", a);
            end
            agent_fwd_half[a] = 1'b0;
            packet = blank(CH_FWD, a, int'(agent_fwd_beat0[a].dst), int'(agent_fwd_beat0[a].op),
                           longint'(agent_fwd_beat0[a].line));
            packet.dat_out[0] = agent_fwd_beat0[a];
            packet.dat_out[1] = agent_fwd_flit_i[a];
            push(packet);
          end
        end
      end

      link_up_q = link_up_i;

      // Inbound links to the home, one flit each per cycle and only with a credit
      req_valid_q <= 1'b0;
      rsp_in_valid_q <= 1'b0;
      dat_in_valid_q <= 1'b0;
      if (link_up_q) begin
        if (req_credits > 0) begin
          chosen = pick_any(CH_REQ);
          if (chosen >= 0) begin
            req_valid_q <= 1'b1;
            req_flit_q <= pool[CH_REQ][chosen].req;
            pool[CH_REQ].delete(chosen);
            req_credits--;
          end
        end
        if (rsp_in_credits > 0) begin
          chosen = pick_any(CH_RSP_IN);
          if (chosen >= 0) begin
            rsp_in_valid_q <= 1'b1;
            rsp_in_flit_q <= pool[CH_RSP_IN][chosen].rsp_in;
            pool[CH_RSP_IN].delete(chosen);
            rsp_in_credits--;
          end
        end
        if (home_beat1_pending) begin
          if (home_beat_gap != 0) beat_now = cycle >= home_beat1_due;
          else beat_now = !chance(knobs.beat_gap_pct);
          if (beat_now) begin
            dat_in_valid_q <= 1'b1;
            dat_in_flit_q <= home_beat1;
            home_beat1_pending = 1'b0;
          end
        end else if (dat_in_credits >= 2) begin
          chosen = pick_any(CH_DAT_IN);
          if (chosen >= 0) begin
            dat_in_valid_q <= 1'b1;
            dat_in_flit_q <= pool[CH_DAT_IN][chosen].dat_in[0];
            home_beat1 = pool[CH_DAT_IN][chosen].dat_in[1];
            home_beat1_pending = 1'b1;
            home_beat1_due = cycle + longint'(home_beat_gap) + 1;
            pool[CH_DAT_IN].delete(chosen);
            dat_in_credits -= 2;
          end
        end
      end

      // Outbound to the agents: one random eligible packet per agent port
      for (int a = 0; a < NUM_PORTS; a++) begin
        picked_snp[a] = -1;
        picked_rsp[a] = -1;
        picked_dat[a] = -1;
        picked_dat_channel[a] = CH_DAT_OUT;
        seen_snp[a] = 0;
        seen_rsp[a] = 0;
        seen_dat[a] = 0;
      end
      foreach (pool[CH_SNP][i]) begin
        d = pool[CH_SNP][i].dst;
        if (eligible(CH_SNP, i)) begin
          seen_snp[d]++;
          if (($urandom % seen_snp[d]) == 0) picked_snp[d] = i;
        end
      end
      foreach (pool[CH_RSP_OUT][i]) begin
        d = pool[CH_RSP_OUT][i].dst;
        if (eligible(CH_RSP_OUT, i)) begin
          seen_rsp[d]++;
          if (($urandom % seen_rsp[d]) == 0) picked_rsp[d] = i;
        end
      end
      foreach (pool[CH_DAT_OUT][i]) begin
        d = pool[CH_DAT_OUT][i].dst;
        if (eligible(CH_DAT_OUT, i) &&
            !agent_beat1_pending[d]) begin
          seen_dat[d]++;
          if (($urandom % seen_dat[d]) == 0) picked_dat[d] = i;
        end
      end
      foreach (pool[CH_FWD][i]) begin
        d = pool[CH_FWD][i].dst;
        if (eligible(CH_FWD, i) &&
            !agent_beat1_pending[d]) begin
          seen_dat[d]++;
          if (($urandom % seen_dat[d]) == 0) begin
            picked_dat[d] = i;
            picked_dat_channel[d] = CH_FWD;
          end
        end
      end

      for (int a = 0; a < NUM_PORTS; a++) begin
        agent_snp_valid_o[a] <= picked_snp[a] >= 0;
        if (picked_snp[a] >= 0) agent_snp_flit_o[a] <= pool[CH_SNP][picked_snp[a]].snp;
        agent_rsp_valid_o[a] <= picked_rsp[a] >= 0;
        if (picked_rsp[a] >= 0) agent_rsp_flit_o[a] <= pool[CH_RSP_OUT][picked_rsp[a]].rsp_out;
        if (agent_beat1_pending[a]) begin
          agent_dat_valid_o[a] <= 1'b1;
          agent_dat_flit_o[a] <= agent_beat1[a];
          agent_beat1_pending[a] = 1'b0;
        end else if (picked_dat[a] >= 0) begin
          agent_dat_valid_o[a] <= 1'b1;
          agent_dat_flit_o[a] <= pool[picked_dat_channel[a]][picked_dat[a]].dat_out[0];
          agent_beat1[a] = pool[picked_dat_channel[a]][picked_dat[a]].dat_out[1];
          agent_beat1_pending[a] = 1'b1;
        end else begin
          agent_dat_valid_o[a] <= 1'b0;
        end
      end

      // Remove delivered packets, highest index first
      for (int a = 0; a < NUM_PORTS; a++) if (picked_snp[a] >= 0) delete_list.push_back(picked_snp[a]);
      delete_list.rsort();
      foreach (delete_list[i]) pool[CH_SNP].delete(delete_list[i]);
      delete_list.delete();
      for (int a = 0; a < NUM_PORTS; a++) if (picked_rsp[a] >= 0) delete_list.push_back(picked_rsp[a]);
      delete_list.rsort();
      foreach (delete_list[i]) pool[CH_RSP_OUT].delete(delete_list[i]);
      delete_list.delete();
      for (int a = 0; a < NUM_PORTS; a++) begin
        if (picked_dat[a] >= 0 && picked_dat_channel[a] == CH_DAT_OUT) delete_list.push_back(picked_dat[a]);
      end
      delete_list.rsort();
      foreach (delete_list[i]) pool[CH_DAT_OUT].delete(delete_list[i]);
      delete_list.delete();
      for (int a = 0; a < NUM_PORTS; a++) begin
        if (picked_dat[a] >= 0 && picked_dat_channel[a] == CH_FWD) delete_list.push_back(picked_dat[a]);
      end
      delete_list.rsort();
      foreach (delete_list[i]) pool[CH_FWD].delete(delete_list[i]);
      delete_list.delete();

      // Credits for the home's outbound links, up to the limit of flits in the fabric
      snp_credit_o <= 1'b0;
      rsp_out_credit_o <= 1'b0;
      dat_out_credit_o <= 1'b0;
      if (link_up_q) begin
        if (snp_given + occupancy(CH_SNP) < int'(knobs.snp_credit_limit) && !credit_withheld[CH_SNP]) begin
          snp_credit_o <= 1'b1;
        end
        if (rsp_out_given + occupancy(CH_RSP_OUT) < int'(knobs.rsp_credit_limit) &&
            !credit_withheld[CH_RSP_OUT]) begin
          rsp_out_credit_o <= 1'b1;
        end
        if (dat_out_given + occupancy(CH_DAT_OUT) < int'(knobs.dat_credit_limit) &&
            !credit_withheld[CH_DAT_OUT]) begin
          dat_out_credit_o <= 1'b1;
        end
      end

      // Agent-side accepts for the next cycle
      for (int a = 0; a < NUM_PORTS; a++) begin
        agent_req_ready_o[a] <= 1'b0;
        agent_rsp_ready_o[a] <= 1'b0;
        agent_dat_ready_o[a] <= 1'b0;
        agent_fwd_ready_o[a] <= 1'b0;
        if (link_up_q) begin
          agent_req_ready_o[a] <= chance(knobs.ready_pct);
          agent_rsp_ready_o[a] <= chance(knobs.ready_pct);
          agent_dat_ready_o[a] <= chance(knobs.ready_pct);
          agent_fwd_ready_o[a] <= chance(knobs.ready_pct);
        end
      end
    end
  end

  // A junk flit on every inbound link for reset tests, sent without credits
  always_comb begin
    req_valid_o = req_valid_q;
    req_flit_o = req_flit_q;
    rsp_in_valid_o = rsp_in_valid_q;
    rsp_in_flit_o = rsp_in_flit_q;
    dat_in_valid_o = dat_in_valid_q;
    dat_in_flit_o = dat_in_flit_q;
    if (junk_i) begin
      req_valid_o = 1'b1;
      req_flit_o = '0;
      req_flit_o.op = REQ_FETCH_OWNED;
      req_flit_o.line = line_addr_t'(JUNK_LINE);
      req_flit_o.txn = txn_t'(8'hA5);
      rsp_in_valid_o = 1'b1;
      rsp_in_flit_o = '0;
      rsp_in_flit_o.op = RIN_DONE_ACK;
      dat_in_valid_o = 1'b1;
      dat_in_flit_o = '0;
      dat_in_flit_o.op = DIN_FLUSH;
      dat_in_flit_o.line = line_addr_t'(JUNK_LINE);
      dat_in_flit_o.state = ST_M;
    end
  end

endmodule
