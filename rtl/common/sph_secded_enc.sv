// Extended Hamming (SECDED) encoder, code word {overall parity, check, data}
module sph_secded_enc #(
    parameter int unsigned DATA_W = 32,
    localparam int unsigned CHECK_W = (DATA_W <= 4) ? 3 : (DATA_W <= 11) ? 4 :
        (DATA_W <= 26) ? 5 : (DATA_W <= 57) ? 6 : (DATA_W <= 120) ? 7 : 8,
    localparam int unsigned CODE_W = DATA_W + CHECK_W + 1
) (
    input  logic [DATA_W-1:0] data_i,
    output logic [CODE_W-1:0] code_o
);

  typedef logic [CHECK_W-1:0][DATA_W-1:0] cover_table_t;

  // Check bit i covers every data bit whose Hamming position has bit i set.
  // The positions are those that are not powers of two, from 3 up.
  function automatic cover_table_t covers();
    cover_table_t table_out;
    int unsigned  count;
    table_out = '0;
    count = 0;
    for (int unsigned p = 3; p < 2 ** CHECK_W; p++) begin
      if ((p & (p - 1)) != 0 && count < DATA_W) begin
        for (int unsigned i = 0; i < CHECK_W; i++) begin
          table_out[i][count] = ((p >> i) & 1) != 0;
        end
        count++;
      end
    end
    return table_out;
  endfunction

  localparam cover_table_t Cover = covers();

  logic [CHECK_W-1:0] check;

  for (genvar i = 0; i < CHECK_W; i++) begin : g_check
    assign check[i] = ^(data_i & Cover[i]);
  end

  assign code_o = {^{check, data_i}, check, data_i};

endmodule
