// A tracker's data slot and memory read: what the slot holds, and whether the
// read still due in it can be used
module sph_tracker_slot (
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,
    input logic spec_issued_i,
    input logic rd_accept_i,
    input logic rd_done_i,
    input logic flush_i,
    input logic snoop_data_i,
    input logic data_taken_i,

    // Memory is the data source, and the tracker still owes a completion
    input  logic memory_source_i,
    input  logic read_wanted_i,
    input  logic recall_i,
    output logic rd_req_o,
    output logic rd_drop_o,

    output logic link_data_o,
    output logic flush_seen_o,
    output logic flush_busy_o,
    output logic mem_valid_o,
    output logic read_outstanding_o,
    output logic read_pending_o,
    output logic read_needed_o,
    output logic data_ready_o,
    output logic spec_unused_o
);

  `include "sph_assert.svh"

  logic flush_seen_q, flush_seen_d;
  logic [1:0] flush_delay_q, flush_delay_d;
  logic [1:0] flush_kept_q, flush_kept_d;
  logic link_data_q, link_data_d;
  logic read_outstanding_q, read_outstanding_d;
  logic read_tainted_q, read_tainted_d;
  logic mem_valid_q, mem_valid_d;
  logic rd_pending_q, rd_pending_d;
  logic rd_drop_q, rd_drop_d;
  logic spec_q, spec_d;
  logic read_is_spec_q, read_is_spec_d;
  logic spec_used_q, spec_used_d;
  logic taken_q;
  logic settled;
  logic usable_read;
  logic read_wanted;

  // A fill from memory goes to the router once a read that will land in the
  // slot is out, and the router waits there for the beats. A read that met the
  // drop flag may have lost a beat, so it is waited for and read again. A read
  // is still outstanding in its done cycle, so the done itself is not needed
  // here, and the memory master's done stays off the completion's path.
  assign usable_read = mem_valid_q || (read_outstanding_q && !read_tainted_q && !rd_drop_q);
  assign spec_unused_o = spec_q && !spec_used_q;
  assign data_ready_o = link_data_q || (memory_source_i && usable_read && !flush_seen_q);
  assign read_wanted = read_wanted_i && memory_source_i && !flush_seen_q && !link_data_q &&
      !mem_valid_q && !read_outstanding_q;

  // Once the router has taken the completion, the slot's source is settled.
  // The router then discards link data for the slot, so a late flush or snoop
  // answer must not drop the memory read that the fill is waiting for.
  assign settled = taken_q || data_taken_i;

  always_comb begin
    flush_seen_d = flush_seen_q || (flush_i && !settled);
    flush_delay_d = {flush_delay_q[0], flush_i};
    flush_kept_d = {flush_kept_q[0], flush_i && !settled};
    link_data_d = link_data_q || flush_kept_q[1] || (snoop_data_i && !taken_q);
    read_outstanding_d = read_outstanding_q;
    read_tainted_d = read_tainted_q || (read_outstanding_q && rd_drop_q);
    mem_valid_d = mem_valid_q;
    rd_pending_d = (read_wanted || rd_pending_q) && !rd_accept_i;
    spec_d = spec_q || spec_issued_i;
    read_is_spec_d = (read_is_spec_q || spec_issued_i) && !rd_accept_i;

    // Data taken from the slot without link data came from the last read. It
    // was ready, so that read was clean, and if it was the speculative one its
    // data is used.
    spec_used_d = spec_used_q || (data_taken_i && !link_data_q && !flush_seen_q && read_is_spec_q);

    if (spec_issued_i || rd_accept_i) begin
      read_outstanding_d = 1'b1;
      read_tainted_d = 1'b0;
    end
    // A read that met the drop flag may have lost a beat, so its data is not used
    if (rd_done_i) begin
      read_outstanding_d = 1'b0;
      mem_valid_d = !(read_tainted_q || rd_drop_q);
    end

    // Memory beats are dropped while the slot holds or expects link data, so a
    // late read never overwrites a flush or recalled data
    rd_drop_d = settled ? rd_drop_q : (flush_seen_d || link_data_d || recall_i);

    if (clear_i) begin
      flush_seen_d = 1'b0;
      flush_delay_d = '0;
      flush_kept_d = '0;
      link_data_d = 1'b0;
      read_tainted_d = 1'b0;
      mem_valid_d = 1'b0;
      rd_drop_d = 1'b0;
      spec_d = spec_issued_i;
      read_is_spec_d = spec_issued_i;
      spec_used_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_seen_q <= 1'b0;
      flush_delay_q <= '0;
      flush_kept_q <= '0;
      link_data_q <= 1'b0;
      read_outstanding_q <= 1'b0;
      read_tainted_q <= 1'b0;
      mem_valid_q <= 1'b0;
      rd_pending_q <= 1'b0;
      rd_drop_q <= 1'b0;
      taken_q <= 1'b0;
      spec_q <= 1'b0;
      read_is_spec_q <= 1'b0;
      spec_used_q <= 1'b0;
    end else begin
      flush_seen_q <= flush_seen_d;
      flush_delay_q <= flush_delay_d;
      flush_kept_q <= flush_kept_d;
      link_data_q <= link_data_d;
      read_outstanding_q <= read_outstanding_d;
      read_tainted_q <= read_tainted_d;
      mem_valid_q <= mem_valid_d;
      rd_pending_q <= rd_pending_d;
      rd_drop_q <= rd_drop_d;
      taken_q <= (taken_q || data_taken_i) && !clear_i;
      spec_q <= spec_d;
      read_is_spec_q <= read_is_spec_d;
      spec_used_q <= spec_used_d;
    end
  end

  assign rd_req_o = read_wanted || rd_pending_q;
  assign rd_drop_o = rd_drop_q;
  assign link_data_o = link_data_q;
  assign flush_seen_o = flush_seen_q;
  assign flush_busy_o = (flush_delay_q != '0);
  assign mem_valid_o = mem_valid_q;
  assign read_outstanding_o = read_outstanding_q;
  assign read_pending_o = rd_pending_q;
  assign read_needed_o = !read_outstanding_q && !mem_valid_q && !flush_seen_q && !link_data_q;

  `SPH_ASSERT(one_read_a, (spec_issued_i || rd_accept_i) |-> !read_outstanding_q, clk_i, rst_ni)
  `SPH_ASSERT(read_done_owed_a, rd_done_i |-> read_outstanding_q, clk_i, rst_ni)
  `SPH_ASSERT(clear_when_idle_a, clear_i |-> (!read_outstanding_q && !rd_pending_q), clk_i, rst_ni)

endmodule
