// Extended Hamming (SECDED) decoder for the code word of sph_secded_enc
//
// The correction takes its syndrome from fix_syndrome_i. A plain decoder ties
// it to syndrome_o. The snoop filter registers syndrome_o instead and corrects
// one cycle later from a RAM output that is held, so the syndrome tree stays
// out of the correcting path.
module sph_secded_dec #(
    parameter int unsigned DATA_W = 32,
    localparam int unsigned CHECK_W = (DATA_W <= 4) ? 3 : (DATA_W <= 11) ? 4 :
        (DATA_W <= 26) ? 5 : (DATA_W <= 57) ? 6 : (DATA_W <= 120) ? 7 : 8,
    localparam int unsigned CODE_W = DATA_W + CHECK_W + 1,
    localparam int unsigned SYNDROME_W = CHECK_W + 1
) (
    input  logic [    CODE_W-1:0] code_i,
    output logic [SYNDROME_W-1:0] syndrome_o,
    input  logic [SYNDROME_W-1:0] fix_syndrome_i,
    output logic [    DATA_W-1:0] data_o,
    output logic                  single_o,
    output logic                  double_o
);

  function automatic int unsigned data_position(int unsigned index);
    int unsigned position;
    int unsigned count;
    position = 3;
    count = 0;
    for (int unsigned p = 3; p < 2 ** CHECK_W; p++) begin
      if ((p & (p - 1)) != 0) begin
        if (count == index) begin
          position = p;
        end
        count++;
      end
    end
    return position;
  endfunction

  logic [DATA_W-1:0] data;
  logic [CHECK_W-1:0] check;
  logic [CHECK_W-1:0] hamming;
  logic overall;
  logic [CHECK_W-1:0] fix_hamming;
  logic fix_overall;
  logic [DATA_W-1:0] flip;
  logic position_valid;

  assign data  = code_i[DATA_W-1:0];
  assign check = code_i[DATA_W+:CHECK_W];

  // Syndrome
  always_comb begin
    hamming = check;
    for (int unsigned d = 0; d < DATA_W; d++) begin
      for (int unsigned i = 0; i < CHECK_W; i++) begin
        if (((data_position(d) >> i) & 1) != 0) begin
          hamming[i] = hamming[i] ^ data[d];
        end
      end
    end
  end

  assign overall = ^code_i;
  assign syndrome_o = {overall, hamming};

  // Correction
  assign fix_hamming = fix_syndrome_i[CHECK_W-1:0];
  assign fix_overall = fix_syndrome_i[CHECK_W];

  always_comb begin
    flip = '0;
    for (int unsigned d = 0; d < DATA_W; d++) begin
      flip[d] = fix_overall && (fix_hamming == CHECK_W'(data_position(d)));
    end
  end

  // A single error may also hit a check bit or the overall parity bit
  always_comb begin
    position_valid = (fix_hamming & (fix_hamming - 1'b1)) == '0;
    for (int unsigned d = 0; d < DATA_W; d++) begin
      if (fix_hamming == CHECK_W'(data_position(d))) begin
        position_valid = 1'b1;
      end
    end
  end

  assign data_o   = data ^ flip;
  assign single_o = fix_overall && position_valid;
  assign double_o = (fix_hamming != '0 && !fix_overall) || (fix_overall && !position_valid);

endmodule
