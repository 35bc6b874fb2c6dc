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

  localparam int unsigned SYNDROMES = 2 ** CHECK_W;

  typedef logic [DATA_W-1:0][CHECK_W-1:0] position_table_t;
  typedef logic [CHECK_W-1:0][DATA_W-1:0] cover_table_t;

  // Hamming positions of the data bits: the positions that are not powers of
  // two, from 3 up. The tables are constants, so no loop is left in the logic.
  function automatic position_table_t positions();
    position_table_t table_out;
    int unsigned count;
    table_out = '0;
    count = 0;
    for (int unsigned p = 3; p < SYNDROMES; p++) begin
      if ((p & (p - 1)) != 0 && count < DATA_W) begin
        table_out[count] = CHECK_W'(p);
        count++;
      end
    end
    return table_out;
  endfunction

  localparam position_table_t Position = positions();

  // Data bits covered by each check bit
  function automatic cover_table_t covers();
    cover_table_t table_out;
    for (int unsigned i = 0; i < CHECK_W; i++) begin
      for (int unsigned d = 0; d < DATA_W; d++) begin
        table_out[i][d] = Position[d][i];
      end
    end
    return table_out;
  endfunction

  localparam cover_table_t Cover = covers();

  // Syndromes of a single error: zero, a check bit or a data position
  function automatic logic [SYNDROMES-1:0] single_syndromes();
    logic [SYNDROMES-1:0] table_out;
    for (int unsigned s = 0; s < SYNDROMES; s++) begin
      table_out[s] = (s & (s - 1)) == 0;
    end
    for (int unsigned d = 0; d < DATA_W; d++) begin
      table_out[Position[d]] = 1'b1;
    end
    return table_out;
  endfunction

  localparam logic [SYNDROMES-1:0] SingleSyndrome = single_syndromes();

  logic [DATA_W-1:0] data;
  logic [CHECK_W-1:0] check;
  logic [CHECK_W-1:0] hamming;
  logic [CHECK_W-1:0] fix_hamming;
  logic fix_overall;
  logic [DATA_W-1:0] flip;
  logic position_valid;

  assign data  = code_i[DATA_W-1:0];
  assign check = code_i[DATA_W+:CHECK_W];

  // Syndrome
  for (genvar i = 0; i < CHECK_W; i++) begin : g_check
    assign hamming[i] = check[i] ^ (^(data & Cover[i]));
  end

  assign syndrome_o  = {^code_i, hamming};

  // Correction
  assign fix_hamming = fix_syndrome_i[CHECK_W-1:0];
  assign fix_overall = fix_syndrome_i[CHECK_W];

  for (genvar d = 0; d < DATA_W; d++) begin : g_flip
    assign flip[d] = fix_overall && fix_hamming == Position[d];
  end

  assign position_valid = SingleSyndrome[fix_hamming];

  assign data_o = data ^ flip;
  assign single_o = fix_overall && position_valid;
  assign double_o = (fix_hamming != '0 && !fix_overall) || (fix_overall && !position_valid);

endmodule
