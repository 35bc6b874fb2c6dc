// Single-port RAM, one-cycle read latency, read data held until the next read
//
// Arrays over 4,096 bits map onto the PDK's 2048x39 macros in 39-bit columns
// when SYNTHESIS or SPH_RAM_MACROS is defined. Smaller arrays, and every array
// in plain simulation, use the behavioural model below. Write data is never
// visible on rdata_o, so a caller can rely on the last read word across writes.
module sph_ram_sp #(
    parameter  int unsigned WIDTH  = 78,
    parameter  int unsigned DEPTH  = 1024,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  `include "sph_assert.svh"

  localparam int unsigned MACRO_WORDS = 2048;
  localparam int unsigned MACRO_BITS = 39;
  localparam int unsigned MACRO_ADDR_W = 11;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam int unsigned ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_BITS;

`ifdef SYNTHESIS
  localparam bit UseMacros = (WIDTH * DEPTH > 4096);
`elsif SPH_RAM_MACROS
  localparam bit UseMacros = (WIDTH * DEPTH > 4096);
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : g_macro
    logic [MACRO_ADDR_W-1:0] row_addr;
    logic [ROW_W-1:0] row;
    logic [PADDED_W-1:0] wdata_padded;
    logic [PADDED_W-1:0] row_rdata[ROWS];

    assign wdata_padded = PADDED_W'(wdata_i);
    assign row_addr = MACRO_ADDR_W'(addr_i);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (req_i && (row == ROW_W'(r))),
            .we_in  (we_i),
            .addr_in(row_addr),
            .wd_in  (wdata_padded[c*MACRO_BITS+:MACRO_BITS]),
            .rd_out (row_rdata[r][c*MACRO_BITS+:MACRO_BITS])
        );
      end
    end

    // Row of the last read picks the output
    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] read_row_q;

      assign row = addr_i[ADDR_W-1-:ROW_W];

      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          read_row_q <= row;
        end
      end

      logic [PADDED_W-1:0] read_row_data;

      always_comb begin
        read_row_data = '0;
        for (int r = 0; r < ROWS; r++) begin
          if (read_row_q == ROW_W'(r)) begin
            read_row_data = row_rdata[r];
          end
        end
      end

      assign rdata_o = read_row_data[WIDTH-1:0];
    end else begin : g_one_row
      assign row = '0;
      assign rdata_o = row_rdata[0][WIDTH-1:0];
    end

  end else begin : g_model
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    logic [WIDTH-1:0] read_word;

    // A depth that is not a power of two is read through a compare with each
    // index, so no address reads past the end of the array
    if (DEPTH == (1 << ADDR_W)) begin : g_full
      assign read_word = mem_q[addr_i];
    end else begin : g_partial
      always_comb begin
        read_word = '0;
        for (int i = 0; i < DEPTH; i++) begin
          if (addr_i == ADDR_W'(i)) begin
            read_word = mem_q[i];
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && we_i && int'(addr_i) < DEPTH) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= read_word;
      end
    end

    assign rdata_o = rdata_q;
  end

  `SPH_ASSERT(addr_in_range_a, !req_i || (int'(addr_i) < DEPTH), clk_i, 1'b1)

endmodule
