// Types shared inside the snoop-filter pipeline
package sph_sf_pkg;

  import sph_cfg_pkg::*;
  import sph_pkg::*;

  // Entry layout: tag code word in the low column, directory code word in the high one
  localparam int unsigned COLUMN_W = 39;
  localparam int unsigned ENTRY_W = 2 * COLUMN_W;
  localparam int unsigned DIR_DATA_W = 32;
  localparam int unsigned CHECK_W = 6;
  localparam int unsigned SYNDROME_W = CHECK_W + 1;
  localparam int unsigned TAG_CODE_W = SF_TAG_W + SYNDROME_W;
  localparam int unsigned DIR_CODE_W = DIR_DATA_W + SYNDROME_W;

  localparam int unsigned OP_QUEUE_DEPTH = 8;
  localparam int unsigned WR_QUEUE_DEPTH = 4;
  localparam int unsigned ERR_QUEUE_DEPTH = 4;
  localparam int unsigned OP_PUSHES = 4;

  typedef logic [BANK_SET_W-1:0] bank_set_t;
  typedef logic [ENTRY_W-1:0] sf_word_t;
  typedef logic [SYNDROME_W-1:0] syndrome_t;
  typedef logic [SF_WAYS-1:0] way_mask_t;

  typedef enum logic [1:0] {
    OP_LOOKUP = 2'd0,
    OP_RMW    = 2'd1,
    OP_VICTIM = 2'd2
  } sf_op_kind_e;

  // way is used by victim reads only, stash by lookups only
  typedef struct packed {
    sf_op_kind_e kind;
    hid_t        hid;
    line_addr_t  line;
    logic        alloc;
    logic        stash;
    agent_t      agent;
    way_t        way;
  } sf_op_t;

  // Pass of the operation in the tag-compare stage
  typedef enum logic [1:0] {
    PASS_NORMAL  = 2'd0,
    PASS_CAPTURE = 2'd1,
    PASS_CORRECT = 2'd2
  } sf_pass_e;

  typedef enum logic [1:0] {
    FAULT_NONE       = 2'd0,
    FAULT_SINGLE     = 2'd1,
    FAULT_DIR_DOUBLE = 2'd2,
    FAULT_TAG_DOUBLE = 2'd3
  } sf_fault_e;

  // Error injection request, as the register block holds it
  typedef struct packed {
    sf_index_t set;
    way_t      way;
    sf_word_t  flip;
  } sf_inject_t;

  typedef struct packed {
    logic    listed;
    sf_dir_t dir;
  } sf_drop_t;

  // An agent's drop applied to the stored field as it is. A pointer list is
  // compacted in place, which keeps it in the ascending order that dir_encode
  // writes, so the result equals dir_encode(dir_remove(dir_decode(dir), agent))
  // without the decode and re-encode.
  function automatic sf_drop_t dir_drop(sf_dir_t dir, agent_t agent);
    localparam int unsigned COUNT_FIELD_W = AGENT_CNT_W;
    sf_drop_t result;
    logic owner_match;
    logic [MAX_POINTERS-1:0] pointer_match;
    logic [MAX_POINTERS-1:0] shift;
    logic [PTR_NUM_W-1:0] num;
    logic [COUNT_FIELD_W-1:0] count;
    logic empty;
    agent_vec_t presence;

    result.dir = dir;
    presence = agent_vec_t'(dir.sharers);
    owner_match = dir.owner_valid && dir.owner == agent
        && (dir.kind == DIR_EXACT || dir.kind == DIR_COUNT);
    num = dir.sharers[MAX_POINTERS*AGENT_W+:PTR_NUM_W];
    count = dir.sharers[COUNT_FIELD_W-1:0];

    // Pointers at or above the dropped one move down by one
    for (int p = 0; p < MAX_POINTERS; p++) begin
      pointer_match[p] = PTR_NUM_W'(p) < num && dir.sharers[p*AGENT_W+:AGENT_W] == agent;
    end
    shift[0] = pointer_match[0];
    for (int p = 1; p < MAX_POINTERS; p++) begin
      shift[p] = shift[p-1] || pointer_match[p];
    end

    result.listed = owner_match;
    empty = 1'b0;
    if (owner_match) begin
      result.dir.owner_valid = 1'b0;
      result.dir.owner = '0;
    end

    unique case (dir.kind)
      DIR_EXACT: begin
        if (SF_POINTER_MODE) begin
          result.listed = owner_match || pointer_match != '0;
          if (!owner_match && pointer_match != '0) begin
            for (int p = 0; p < MAX_POINTERS; p++) begin
              if (shift[p]) begin
                result.dir.sharers[p*AGENT_W+:AGENT_W] = (p + 1 < MAX_POINTERS) ?
                    dir.sharers[((p+1)%MAX_POINTERS)*AGENT_W+:AGENT_W] : '0;
              end
            end
            num = num - 1'b1;
            result.dir.sharers[MAX_POINTERS*AGENT_W+:PTR_NUM_W] = num;
          end
          empty = num == '0;
        end else begin
          result.listed = owner_match || presence[agent];
          if (!owner_match) begin
            presence[agent] = 1'b0;
          end
          result.dir.sharers = SHARER_FIELD_W'(presence);
          empty = presence == '0;
        end
      end
      DIR_COUNT: begin
        result.listed = owner_match || count != '0;
        if (!owner_match && count != '0) begin
          count = count - 1'b1;
          result.dir.sharers[COUNT_FIELD_W-1:0] = count;
          if (count == '0) begin
            result.dir.kind = DIR_EXACT;
          end
        end
        empty = count == '0;
      end
      default: ;
    endcase

    if (empty && !result.dir.owner_valid) begin
      result.dir = '0;
    end
    return result;
  endfunction

endpackage
