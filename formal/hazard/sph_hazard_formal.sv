// Proof top: lines drawn from four addresses so that entries collide often
module sph_hazard_formal
  import sph_cfg_pkg::*;
  import sph_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       r_search_valid_i,
    input logic [1:0] r_search_sel_i,
    input logic       r_insert_valid_i,
    input hid_t       r_insert_hid_i,
    input logic       e_search_valid_i,
    input logic [1:0] e_search_sel_i,
    input logic       claim_valid_i,
    input hid_t       claim_hid_i,
    input logic [1:0] claim_sel_i,
    input logic       release_valid_i,
    input hid_t       release_hid_i,
    input logic       slot_release_valid_i,
    input hid_t       slot_release_hid_i,
    input logic       handoff_valid_i,
    input hid_t       handoff_hid_i,
    input hid_t       handoff_to_i
);

  logic reset_done_q = 1'b0;

  // One reset at the start; the rest of the run is out of reset
  always_ff @(posedge clk_i) begin
    reset_done_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == reset_done_q);
  end

  function automatic line_addr_t pick_line(logic [1:0] sel);
    line_addr_t line;
    line = '0;
    line[SLICE_BITS+:2] = sel;
    return line;
  endfunction

  sph_hazard u_hazard (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .r_search_valid_i    (r_search_valid_i),
      .r_search_line_i     (pick_line(r_search_sel_i)),
      .r_busy_o            (),
      .r_insert_valid_i    (r_insert_valid_i),
      .r_insert_hid_i      (r_insert_hid_i),
      .r_stall_o           (),
      .e_search_valid_i    (e_search_valid_i),
      .e_search_line_i     (pick_line(e_search_sel_i)),
      .e_busy_o            (),
      .e_active_hid_o      (),
      .claim_valid_i       (claim_valid_i),
      .claim_ready_o       (),
      .claim_hid_i         (claim_hid_i),
      .claim_line_i        (pick_line(claim_sel_i)),
      .claim_done_valid_o  (),
      .claim_done_busy_o   (),
      .claim_done_hid_o    (),
      .release_valid_i     (release_valid_i),
      .release_hid_i       (release_hid_i),
      .slot_release_valid_i(slot_release_valid_i),
      .slot_release_hid_i  (slot_release_hid_i),
      .handoff_valid_i     (handoff_valid_i),
      .handoff_hid_i       (handoff_hid_i),
      .handoff_to_i        (handoff_to_i),
      .wake_valid_o        (),
      .wake_hid_o          ()
  );

endmodule
