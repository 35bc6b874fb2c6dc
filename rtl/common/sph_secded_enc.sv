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

  // Hamming position of data bit index: the positions that are not powers of two, from 3 up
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

  logic [CHECK_W-1:0] check;

  // Check bit i covers every data bit whose position has bit i set
  always_comb begin
    check = '0;
    for (int unsigned d = 0; d < DATA_W; d++) begin
      for (int unsigned i = 0; i < CHECK_W; i++) begin
        if (((data_position(d) >> i) & 1) != 0) begin
          check[i] = check[i] ^ data_i[d];
        end
      end
    end
  end

  assign code_o = {^{check, data_i}, check, data_i};

endmodule
