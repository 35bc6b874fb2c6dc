// One-read one-write RAM, read data one cycle after rd_en_i
module sph_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  // Arrays over this size go to register-file macros in synthesis, or in
  // simulation with SPH_RAM_MACROS defined. A read of the word being written
  // in the same cycle is undefined in the macro, so callers keep them apart.
  localparam int unsigned FLOP_LIMIT_BITS = 4096;

`ifdef SYNTHESIS
  localparam bit MACROS_ALLOWED = 1'b1;
`elsif SPH_RAM_MACROS
  localparam bit MACROS_ALLOWED = 1'b1;
`else
  localparam bit MACROS_ALLOWED = 1'b0;
`endif
  localparam bit USE_MACROS = MACROS_ALLOWED && (WIDTH * DEPTH > FLOP_LIMIT_BITS);

  // Macro shape: the shallowest register file that holds DEPTH, stacked in
  // rows of 128 words past that
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

  if (!USE_MACROS) begin : gen_flops

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rd_data_q;
    logic [WIDTH-1:0] rd_entry;

    // A depth that is not a power of two is read through a compare with each
    // index, so no address reads past the end of the array
    always_ff @(posedge clk_i) begin
      if (wr_en_i && int'(wr_addr_i) < DEPTH) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    if (DEPTH == (1 << ADDR_W)) begin : gen_full
      assign rd_entry = mem_q[rd_addr_i];
    end else begin : gen_partial
      always_comb begin
        rd_entry = '0;
        for (int i = 0; i < DEPTH; i++) begin
          if (rd_addr_i == ADDR_W'(i)) begin
            rd_entry = mem_q[i];
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= rd_entry;
      end
    end

    assign rd_data_o = rd_data_q;

  end else begin : gen_macros

    logic [PADDED_WIDTH-1:0] wr_data_padded;
    logic [PADDED_WIDTH-1:0] rd_data_row[ROWS];
    logic [MACRO_ADDR_W-1:0] wr_word;
    logic [MACRO_ADDR_W-1:0] rd_word;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;

    assign wr_data_padded = PADDED_WIDTH'(wr_data_i);

    if (ROWS > 1) begin : gen_row_select
      assign wr_word = wr_addr_i[MACRO_ADDR_W-1:0];
      assign rd_word = rd_addr_i[MACRO_ADDR_W-1:0];
      assign wr_row  = wr_addr_i[ADDR_W-1:MACRO_ADDR_W];
      assign rd_row  = rd_addr_i[ADDR_W-1:MACRO_ADDR_W];
    end else begin : gen_one_row
      assign wr_word = MACRO_ADDR_W'(wr_addr_i);
      assign rd_word = MACRO_ADDR_W'(rd_addr_i);
      assign wr_row  = '0;
      assign rd_row  = '0;
    end

    // The macro's Liberty gives no enable polarity, so we drive enables and
    // the write mask active high, as the simulation models take them
    for (genvar row = 0; row < ROWS; row++) begin : gen_row
      logic row_wr_en;
      logic row_rd_en;

      assign row_wr_en = wr_en_i && (wr_row == ROW_W'(row));
      assign row_rd_en = rd_en_i && (rd_row == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
        logic [MACRO_WIDTH-1:0] column_wr_data;
        logic [MACRO_WIDTH-1:0] column_rd_data;

        assign column_wr_data = wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign rd_data_row[row][column*MACRO_WIDTH+:MACRO_WIDTH] = column_rd_data;

        if (MACRO_DEPTH == 32) begin : gen_rf32
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_rd_en),
              .raddr_in (rd_word),
              .rdata_out(column_rd_data),
              .wen_in   (row_wr_en),
              .waddr_in (wr_word),
              .wdata_in (column_wr_data),
              .wmask_in ('1)
          );
        end else if (MACRO_DEPTH == 64) begin : gen_rf64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_rd_en),
              .raddr_in (rd_word),
              .rdata_out(column_rd_data),
              .wen_in   (row_wr_en),
              .waddr_in (wr_word),
              .wdata_in (column_wr_data),
              .wmask_in ('1)
          );
        end else begin : gen_rf128
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_rd_en),
              .raddr_in (rd_word),
              .rdata_out(column_rd_data),
              .wen_in   (row_wr_en),
              .waddr_in (wr_word),
              .wdata_in (column_wr_data),
              .wmask_in ('1)
          );
        end
      end
    end

    // Row of the last read selects the output
    if (ROWS > 1) begin : gen_row_mux
      logic [ROW_W-1:0] rd_row_q;

      always_ff @(posedge clk_i) begin
        if (rd_en_i) begin
          rd_row_q <= rd_row;
        end
      end

      logic [PADDED_WIDTH-1:0] rd_row_data;

      always_comb begin
        rd_row_data = '0;
        for (int row = 0; row < ROWS; row++) begin
          if (rd_row_q == ROW_W'(row)) begin
            rd_row_data = rd_data_row[row];
          end
        end
      end

      assign rd_data_o = rd_row_data[WIDTH-1:0];
    end else begin : gen_no_row_mux
      assign rd_data_o = rd_data_row[0][WIDTH-1:0];
    end

  end

endmodule
