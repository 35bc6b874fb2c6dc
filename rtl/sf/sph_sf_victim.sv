// Way choice for an allocating miss: invalid way, else no owner, else rotating
module sph_sf_victim
  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_sf_pkg::*;
(
    input  way_mask_t free_i,
    input  way_mask_t candidate_i,
    input  way_mask_t no_owner_i,
    input  way_mask_t rotate_mask_i,
    output logic      free_valid_o,
    output way_t      free_way_o,
    output logic      victim_valid_o,
    output way_mask_t victim_onehot_o,
    output way_t      victim_way_o
);

  way_mask_t preferred;
  way_mask_t upper;
  way_mask_t pick_from;

  // Lowest set bit, by a prefix fill rather than the carry chain of x & -x
  function automatic way_mask_t lowest(way_mask_t mask);
    way_mask_t at_or_above;
    at_or_above = mask;
    for (int distance = 1; distance < SF_WAYS; distance = distance * 2) begin
      at_or_above = at_or_above | (at_or_above << distance);
    end
    return mask & ~(at_or_above << 1);
  endfunction

  function automatic way_t encode(way_mask_t onehot);
    way_t index;
    index = '0;
    for (int position = 0; position < SF_WAYS; position++) begin
      if (onehot[position]) begin
        index = index | way_t'(position);
      end
    end
    return index;
  endfunction

  // Lowest free way
  assign free_way_o = encode(lowest(free_i));
  assign free_valid_o = (free_i != '0);

  // First preferred candidate at or above the rotating pointer, else the lowest
  assign preferred = ((candidate_i & no_owner_i) != '0) ? (candidate_i & no_owner_i) : candidate_i;
  assign upper = preferred & rotate_mask_i;
  assign pick_from = (upper != '0) ? upper : preferred;
  assign victim_onehot_o = lowest(pick_from);
  assign victim_way_o = encode(victim_onehot_o);
  assign victim_valid_o = (candidate_i != '0);

endmodule
