// One code width: clean words, every single flip, sampled double flips
module tb_secded_width #(
    parameter int unsigned DATA_W = 32,
    parameter int unsigned DOUBLE_SAMPLES = 1000,
    parameter int unsigned SEED = 1
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  int checks;

  localparam int unsigned CHECK_W = (DATA_W <= 4) ? 3 : (DATA_W <= 11) ? 4 :
      (DATA_W <= 26) ? 5 : (DATA_W <= 57) ? 6 : (DATA_W <= 120) ? 7 : 8;
  localparam int unsigned CODE_W = DATA_W + CHECK_W + 1;
  localparam int unsigned SYNDROME_W = CHECK_W + 1;
  localparam int unsigned WORDS = 64;

  logic [DATA_W-1:0] data;
  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] flip;
  logic [CODE_W-1:0] received;
  logic [SYNDROME_W-1:0] syndrome;
  logic [DATA_W-1:0] decoded;
  logic single;
  logic double;

  sph_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i(data),
      .code_o(code)
  );

  assign received = code ^ flip;

  sph_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code_i        (received),
      .syndrome_o    (syndrome),
      .fix_syndrome_i(syndrome),
      .data_o        (decoded),
      .single_o      (single),
      .double_o      (double)
  );

  function automatic logic [DATA_W-1:0] random_data();
    logic [63:0] value;
    value = {$urandom, $urandom};
    return value[DATA_W-1:0];
  endfunction

  task automatic check(input string what, input int expect_single, input int expect_double,
                       input logic expect_data_ok);
    #1;
    checks++;
    if (single !== logic'(expect_single) || double !== logic'(expect_double)
        || (expect_data_ok && decoded !== data)) begin
      errors_o++;
      if (errors_o < 10) begin
        $display("ERROR width %0d %s: data %h flip %h single %b double %b decoded %h", DATA_W,
                 what, data, flip, single, double, decoded);
      end
    end
  endtask

  initial begin
    int a;
    int b;
    done_o = 1'b0;
    errors_o = 0;
    checks = 0;
    flip = '0;
    data = '0;
    void'($urandom(SEED));
    @(posedge clk_i);

    for (int word = 0; word < WORDS; word++) begin
      data = (word == 0) ? '0 : (word == 1) ? '1 : random_data();
      flip = '0;
      #1;
      if (code[DATA_W-1:0] !== data || ^code !== 1'b0) begin
        errors_o++;
        $display("ERROR width %0d: code %h not systematic or odd parity", DATA_W, code);
      end
      check("clean", 0, 0, 1'b1);
      if (syndrome !== '0) begin
        errors_o++;
        $display("ERROR width %0d: clean word has syndrome %h", DATA_W, syndrome);
      end

      // Every single-bit error
      for (int bit_index = 0; bit_index < CODE_W; bit_index++) begin
        flip = '0;
        flip[bit_index] = 1'b1;
        check("single", 1, 0, 1'b1);
      end

      // Sampled double-bit errors
      for (int sample = 0; sample < DOUBLE_SAMPLES / WORDS; sample ++) begin
        a = $urandom_range(CODE_W - 1);
        do begin
          b = $urandom_range(CODE_W - 1);
        end while (b == a);
        flip = '0;
        flip[a] = 1'b1;
        flip[b] = 1'b1;
        check("double", 0, 1, 1'b0);
      end
      @(posedge clk_i);
    end

    flip = '0;
    $display("width %0d: %0d checks, %0d errors", DATA_W, checks, errors_o);
    done_o = 1'b1;
  end

endmodule
