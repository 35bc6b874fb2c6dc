// Set evaluation of one bank: tag compare, hit-way select, way choice, syndromes
//
// The first pass works on raw RAM data and only reports whether any syndrome
// is nonzero. Its fix syndromes are zero, so the correction XOR passes the
// data unchanged. In the correcting pass the RAM output is held and the
// registered syndromes of the first pass correct it. The same pass classifies
// each way's fault and builds the repair words for the ways that are not held
// by a tracker or slot. A victim read looks at the one way that it names.
module sph_sf_lookup
  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_sf_pkg::*;
(
    input  sf_word_t   [SF_WAYS-1:0] words_i,
    input  syndrome_t  [SF_WAYS-1:0] fix_tag_i,
    input  syndrome_t  [SF_WAYS-1:0] fix_dir_i,
    input  way_mask_t                busy_i,
    input  way_mask_t                live_i,
    input  line_addr_t               line_i,
    input  way_t                     named_way_i,
    input  logic                     alloc_i,
    input  logic                     stash_i,
    input  way_mask_t                rotate_mask_i,
    output syndrome_t  [SF_WAYS-1:0] tag_syndrome_o,
    output syndrome_t  [SF_WAYS-1:0] dir_syndrome_o,
    output logic                     syndrome_any_o,
    output sf_fault_e  [SF_WAYS-1:0] fault_o,
    output logic                     hit_o,
    output way_t                     hit_way_o,
    output sf_dir_t                  hit_dir_o,
    output logic                     hit_busy_o,
    output way_t                     victim_way_o,
    output sf_entry_t                victim_o,
    output logic                     retired_in_set_o,
    output logic                     shared_all_in_set_o,
    // Lookup result
    output way_t                     way_o,
    output logic                     reserve_o,
    output logic                     need_victim_o,
    output logic                     park_o,
    output logic                     recover_o,
    output logic                     stash_way_o,
    output way_mask_t                repair_o,
    output sf_word_t   [SF_WAYS-1:0] repair_word_o,
    output sf_tag_t    [SF_WAYS-1:0] fixed_tag_o,
    output logic                     named_match_o,
    output sf_dir_t                  named_dir_o
);

  sf_tag_t [SF_WAYS-1:0] tag;
  sf_dir_t [SF_WAYS-1:0] dir;
  sf_tag_t [SF_WAYS-1:0] fixed_tag;
  logic [SF_WAYS-1:0][DIR_DATA_W-1:0] fixed_dir;
  logic [SF_WAYS-1:0] tag_single;
  logic [SF_WAYS-1:0] tag_double;
  logic [SF_WAYS-1:0] dir_single;
  logic [SF_WAYS-1:0] dir_double;
  way_mask_t lost;
  way_mask_t valid;
  way_mask_t retired;
  way_mask_t match;
  way_mask_t free;
  way_mask_t candidate;
  way_mask_t no_owner;
  way_mask_t victim_onehot;
  logic free_valid;
  way_t free_way;
  logic victim_valid;
  logic [SF_WAYS-1:0] syndrome_nonzero;

  localparam sf_dir_t SharedAllDir = '{kind: DIR_SHARED_ALL, default: '0};
  localparam sf_dir_t RetiredDir = '{kind: DIR_RETIRED, default: '0};

  for (genvar w = 0; w < SF_WAYS; w++) begin : g_way
    sph_secded_dec #(
        .DATA_W(SF_TAG_W)
    ) u_tag_dec (
        .code_i        (words_i[w][TAG_CODE_W-1:0]),
        .syndrome_o    (tag_syndrome_o[w]),
        .fix_syndrome_i(fix_tag_i[w]),
        .data_o        (fixed_tag[w]),
        .single_o      (tag_single[w]),
        .double_o      (tag_double[w])
    );

    sph_secded_dec #(
        .DATA_W(DIR_DATA_W)
    ) u_dir_dec (
        .code_i        (words_i[w][COLUMN_W+:DIR_CODE_W]),
        .syndrome_o    (dir_syndrome_o[w]),
        .fix_syndrome_i(fix_dir_i[w]),
        .data_o        (fixed_dir[w]),
        .single_o      (dir_single[w]),
        .double_o      (dir_double[w])
    );

    assign syndrome_nonzero[w] = (tag_syndrome_o[w] != '0) || (dir_syndrome_o[w] != '0);

    // Fault class, worst first
    always_comb begin
      fault_o[w] = FAULT_NONE;
      if (tag_double[w]) begin
        fault_o[w] = FAULT_TAG_DOUBLE;
      end else if (dir_double[w]) begin
        fault_o[w] = FAULT_DIR_DOUBLE;
      end else if (tag_single[w] || dir_single[w]) begin
        fault_o[w] = FAULT_SINGLE;
      end
    end

    // View of the way. A lost tag in a way held by a tracker or slot matches
    // nothing, because the holder rewrites the way whole at completion. A
    // done-ack entry's way is final, so it is retired like an idle one.
    always_comb begin
      tag[w]  = fixed_tag[w];
      dir[w]  = sf_dir_t'(fixed_dir[w][SF_DIR_W-1:0]);
      lost[w] = 1'b0;
      if (tag_double[w] && live_i[w]) begin
        lost[w] = 1'b1;
      end else if (tag_double[w]) begin
        dir[w] = RetiredDir;
      end else if (dir_double[w]) begin
        dir[w] = SharedAllDir;
      end
    end

    assign retired[w] = !lost[w] && dir[w].kind == DIR_RETIRED;
    assign valid[w] = !lost[w] && dir[w].kind != DIR_INVALID && dir[w].kind != DIR_RETIRED;
    assign match[w] = valid[w] && tag[w] == line_tag(line_i);
    assign free[w] = !lost[w] && dir[w].kind == DIR_INVALID && !busy_i[w];
    assign candidate[w] = valid[w] && !busy_i[w];
    assign no_owner[w] = !dir[w].owner_valid;

    // Repair word of a faulty way that is not busy
    sph_sf_word_enc u_repair_enc (
        .tag_i (tag_double[w] ? '0 : fixed_tag[w]),
        .dir_i (dir[w]),
        .word_o(repair_word_o[w])
    );

    assign repair_o[w] = (fault_o[w] != FAULT_NONE) && !live_i[w];
  end

  assign fixed_tag_o = fixed_tag;

  assign syndrome_any_o = (syndrome_nonzero != '0);

  // Hit way; more than one match cannot happen with a single code error. The
  // lowest match is found by a prefix fill rather than the carry chain of x & -x.
  way_mask_t hit_onehot;
  way_mask_t match_at_or_above;

  always_comb begin
    match_at_or_above = match;
    for (int distance = 1; distance < SF_WAYS; distance = distance * 2) begin
      match_at_or_above = match_at_or_above | (match_at_or_above << distance);
    end
  end

  assign hit_onehot = match & ~(match_at_or_above << 1);

  always_comb begin
    hit_way_o = '0;
    hit_dir_o = '0;
    for (int w = 0; w < SF_WAYS; w++) begin
      if (hit_onehot[w]) begin
        hit_way_o = hit_way_o | way_t'(w);
        hit_dir_o = hit_dir_o | dir[w];
      end
    end
  end

  assign hit_o = (match != '0);
  assign hit_busy_o = (hit_onehot & busy_i) != '0;

  sph_sf_victim u_victim (
      .free_i         (free),
      .candidate_i    (candidate),
      .no_owner_i     (no_owner),
      .rotate_mask_i  (rotate_mask_i),
      .free_valid_o   (free_valid),
      .free_way_o     (free_way),
      .victim_valid_o (victim_valid),
      .victim_onehot_o(victim_onehot),
      .victim_way_o   (victim_way_o)
  );

  // Victim entry by one-hot select
  always_comb begin
    victim_o = '0;
    for (int w = 0; w < SF_WAYS; w++) begin
      if (victim_onehot[w]) begin
        victim_o = victim_o | sf_entry_t'({tag[w], dir[w]});
      end
    end
  end
  assign retired_in_set_o = (retired != '0);

  // Lookup result. Every hit reserves its way. A stash miss takes a free way
  // through the same priority as an allocating miss, or nothing, so it never
  // parks and never asks for a victim.
  always_comb begin
    way_o = '0;
    reserve_o = 1'b0;
    need_victim_o = 1'b0;
    park_o = 1'b0;
    stash_way_o = 1'b0;
    if (hit_o) begin
      way_o = hit_way_o;
      reserve_o = 1'b1;
      recover_o = hit_dir_o.kind == DIR_SHARED_ALL;
      stash_way_o = stash_i;
    end else begin
      recover_o = retired_in_set_o;
      if ((alloc_i || stash_i) && free_valid) begin
        way_o = free_way;
        reserve_o = 1'b1;
        stash_way_o = stash_i;
      end else if (alloc_i && victim_valid) begin
        way_o = victim_way_o;
        reserve_o = 1'b1;
        need_victim_o = 1'b1;
      end else if (alloc_i) begin
        park_o = 1'b1;
      end
    end
  end

  // Named way of a victim read. The way is reserved, so a lost tag can only
  // have been the victim's own, and a directory field that still shows a copy
  // is then recovered by broadcast.
  sf_dir_t named_raw_dir;
  logic named_tag_double;
  logic named_dir_double;

  always_comb begin
    named_raw_dir = '0;
    named_tag_double = 1'b0;
    named_dir_double = 1'b0;
    named_match_o = 1'b0;
    for (int w = 0; w < SF_WAYS; w++) begin
      if (named_way_i == way_t'(w)) begin
        named_raw_dir = sf_dir_t'(fixed_dir[w][SF_DIR_W-1:0]);
        named_tag_double = tag_double[w];
        named_dir_double = dir_double[w];
        named_match_o = match[w];
      end
    end
    named_dir_o = named_raw_dir;
    if (named_tag_double) begin
      named_match_o = named_dir_double || (named_raw_dir.kind != DIR_INVALID
          && named_raw_dir.kind != DIR_RETIRED);
      named_dir_o = SharedAllDir;
    end else if (named_dir_double) begin
      named_dir_o = SharedAllDir;
    end
  end

  always_comb begin
    shared_all_in_set_o = 1'b0;
    for (int w = 0; w < SF_WAYS; w++) begin
      if (valid[w] && dir[w].kind == DIR_SHARED_ALL) begin
        shared_all_in_set_o = 1'b1;
      end
    end
  end

endmodule
