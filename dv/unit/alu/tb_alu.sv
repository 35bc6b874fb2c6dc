// Atomic ALU against a model written from the Atomics table, one beat a cycle
module tb_alu;

  import sph_cfg_pkg::*;
  import sph_pkg::*;

  localparam int unsigned LATENCY = 5;
  localparam int unsigned SIDE_W = 8;
  localparam int unsigned BEATS = 20_000;

  typedef struct {
    longint            cycle;
    logic              beat;
    data_t             data;
    logic [SIDE_W-1:0] side;
  } expected_t;

  logic clk;
  logic rst_n;
  int errors;
  int checked;
  int changed;
  int cas_matches;
  longint cycle;

  logic valid_in;
  logic apply;
  logic beat_in;
  atomic_args_t args;
  data_t data_in;
  logic [SIDE_W-1:0] side_in;
  logic valid_out;
  logic beat_out;
  data_t data_out;
  logic [SIDE_W-1:0] side_out;

  expected_t expected_q[$];

  sph_atomic_alu #(
      .SIDE_W(SIDE_W)
  ) u_alu (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid_in),
      .apply_i(apply),
      .beat_i (beat_in),
      .args_i (args),
      .data_i (data_in),
      .side_i (side_in),
      .valid_o(valid_out),
      .beat_o (beat_out),
      .data_o (data_out),
      .side_o (side_out)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic data_t random_beat();
    data_t data;
    for (int w = 0; w < DATA_W / 32; w++) data[w*32+:32] = $urandom();
    return data;
  endfunction

  function automatic bit compare_hits(data_t old, atomic_args_t a);
    int offset;
    bit hit;
    offset = (a.wide ? int'(a.word[2:1]) * 2 : int'(a.word[2:0])) * 32;
    hit = 1'b1;
    for (int i = 0; i < (a.wide ? 64 : 32); i++) if (old[offset+i] != a.compare[i]) hit = 1'b0;
    return hit;
  endfunction

  // The beat with the operand changes, at 4-byte word atomic_word of the line
  function automatic data_t model(data_t old, logic beat, logic apply_op, atomic_args_t a);
    data_t result;
    int bits;
    int offset;
    logic [63:0] mask;
    logic [63:0] value;
    logic [63:0] updated;
    result = old;
    if (!apply_op || beat != a.word[3]) return result;
    bits   = a.wide ? 64 : 32;
    offset = (a.wide ? int'(a.word[2:1]) * 2 : int'(a.word[2:0])) * 32;
    mask   = a.wide ? '1 : 64'h0000_0000_ffff_ffff;
    value  = '0;
    for (int i = 0; i < bits; i++) value[i] = old[offset+i];
    case (a.op)
      ATOMIC_ADD:  updated = (value + a.operand) & mask;
      ATOMIC_SWAP: updated = a.operand & mask;
      ATOMIC_CAS:  updated = (value == (a.compare & mask)) ? (a.operand & mask) : value;
      default:     updated = value;
    endcase
    for (int i = 0; i < bits; i++) result[offset+i] = updated[i];
    return result;
  endfunction

  // Operands near the edges of the add, and compares that match
  task automatic drive_beat(bit valid);
    data_t data;
    atomic_args_t next;
    int offset;
    next.op = atomic_op_e'($urandom_range(3));
    next.wide = $urandom_range(1);
    next.word = 4'($urandom_range(15));
    next.operand = {$urandom(), $urandom()};
    next.compare = {$urandom(), $urandom()};
    data = random_beat();
    offset = (next.wide ? int'(next.word[2:1]) * 2 : int'(next.word[2:0])) * 32;
    case ($urandom_range(
        3
    ))
      0: begin
        for (int i = 0; i < (next.wide ? 64 : 32); i++) data[offset+i] = 1'b1;
        if ($urandom_range(1)) data[offset+32+:32] = 32'h0000_0001;
        next.operand = 64'(1 + $urandom_range(3));
      end
      1: begin
        for (int i = 0; i < (next.wide ? 64 : 32); i++) next.compare[i] = data[offset+i];
      end
      default: ;
    endcase
    valid_in <= valid;
    apply <= ($urandom_range(9) != 0);
    beat_in <= $urandom_range(1);
    args <= next;
    data_in <= data;
    side_in <= SIDE_W'($urandom());
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (valid_in) begin
        expected_q.push_back('{cycle: cycle, beat: beat_in,
                             data: model(data_in, beat_in, apply, args), side: side_in});
        if (model(data_in, beat_in, apply, args) != data_in) changed++;
        if (apply && args.op == ATOMIC_CAS && beat_in == args.word[3] && compare_hits(
                data_in, args
            )) begin
          cas_matches++;
        end
      end
      if (valid_out) begin
        if (expected_q.size() == 0) begin
          $error("output beat with nothing expected");
          errors++;
        end else begin
          expected_t expected;
          expected = expected_q.pop_front();
          if (beat_out != expected.beat || data_out != expected.data || side_out != expected.side) begin
            $error("beat %0d: got %h, expected %h", checked, data_out, expected.data);
            errors++;
          end
          if (cycle - expected.cycle != LATENCY) begin
            $error("beat %0d: out after %0d cycles, expected %0d", checked, cycle - expected.cycle,
                   LATENCY);
            errors++;
          end
          checked++;
        end
      end
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checked = 0;
    changed = 0;
    cas_matches = 0;
    cycle = 0;
    rst_n = 1'b0;
    valid_in = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Full rate, then with gaps
    for (int i = 0; i < BEATS; i++) begin
      @(negedge clk);
      drive_beat(i < BEATS / 2 || $urandom_range(2) == 0);
    end
    @(negedge clk);
    valid_in <= 1'b0;
    repeat (LATENCY + 2) @(posedge clk);

    if (expected_q.size() != 0) begin
      $error("%0d beats never came out", expected_q.size());
      errors++;
    end
    if (changed == 0 || cas_matches == 0) begin
      $error("stimulus missed changes (%0d) or compare-swap matches (%0d)", changed,
             cas_matches);
      errors++;
    end
    $display("tb_alu: %0d beats checked, %0d changed, %0d compare-swap matches", checked,
             changed, cas_matches);
    if (errors != 0) $fatal(1, "tb_alu: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
