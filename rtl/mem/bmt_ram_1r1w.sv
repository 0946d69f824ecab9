// One-read one-write RAM wrapper

module bmt_ram_1r1w #(
  parameter int unsigned DEPTH  = 64,
  parameter int unsigned WIDTH  = 64,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              wr_en,
  input  logic [ADDR_W-1:0] wr_addr,
  input  logic [WIDTH-1:0]  wr_data,
  input  logic              rd_en,
  input  logic [ADDR_W-1:0] rd_addr,
  output logic [WIDTH-1:0]  rd_data
);

`ifdef BMT_ASAP7
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 32) ? 32 : ((DEPTH <= 64) ? 64 : 128);
  localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int unsigned MAX_FLOP_BITS = 4096;

  // Arrays of up to 4,096 bits, or shallower than half a register file, stay flops
  localparam bit USE_MACROS = (DEPTH * WIDTH > MAX_FLOP_BITS) && (2 * DEPTH >= MACRO_DEPTH);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // Map arrays of whole register-file depth to the PDK register files
  if (USE_MACROS) begin : g_macros
`ifdef BMT_ASAP7
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PAD_W = COLUMNS * MACRO_WIDTH;
    localparam int unsigned PAD_ADDR_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;

    logic [PAD_ADDR_W-1:0]             wr_addr_padded;
    logic [PAD_ADDR_W-1:0]             rd_addr_padded;
    logic [ROW_W-1:0]                  wr_row;
    logic [ROW_W-1:0]                  rd_row;
    logic [ROW_W-1:0]                  read_row_q;
    logic                              read_q;
    logic [PAD_W-1:0]                  wr_data_padded;
    logic [ROWS-1:0][PAD_W-1:0]        macro_rd_data;
    logic [PAD_W-1:0]                  read_word;
    logic [WIDTH-1:0]                  hold_q;

    // Pad the address of an array shallower than one register file
    assign wr_addr_padded = PAD_ADDR_W'(wr_addr);
    assign rd_addr_padded = PAD_ADDR_W'(rd_addr);

    if (ROWS > 1) begin : g_row_sel
      assign wr_row = wr_addr_padded[PAD_ADDR_W-1:MACRO_ADDR_W];
      assign rd_row = rd_addr_padded[PAD_ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    assign wr_data_padded = PAD_W'(wr_data);

    // Tile the array, the last column and row padded; every write writes whole words
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic                    macro_wen;
        logic                    macro_ren;
        logic [MACRO_WIDTH-1:0]  macro_wdata;
        logic [MACRO_WIDTH-1:0]  macro_rdata;

        assign macro_wen = wr_en && (wr_row == ROW_W'(row));
        assign macro_ren = rd_en && (rd_row == ROW_W'(row));
        assign macro_wdata = wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign macro_rd_data[row][column*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

        if (MACRO_DEPTH == 32) begin : g_rf32
          fakeregfile_32x46 u_macro (
            .rclk      (clk),
            .wclk      (clk),
            .ren_in    (macro_ren),
            .raddr_in  (rd_addr_padded[MACRO_ADDR_W-1:0]),
            .rdata_out (macro_rdata),
            .wen_in    (macro_wen),
            .waddr_in  (wr_addr_padded[MACRO_ADDR_W-1:0]),
            .wdata_in  (macro_wdata),
            .wmask_in  ('1)
          );
        end else if (MACRO_DEPTH == 64) begin : g_rf64
          fakeregfile_64x64 u_macro (
            .rclk      (clk),
            .wclk      (clk),
            .ren_in    (macro_ren),
            .raddr_in  (rd_addr_padded[MACRO_ADDR_W-1:0]),
            .rdata_out (macro_rdata),
            .wen_in    (macro_wen),
            .waddr_in  (wr_addr_padded[MACRO_ADDR_W-1:0]),
            .wdata_in  (macro_wdata),
            .wmask_in  ('1)
          );
        end else begin : g_rf128
          fakeregfile_128x64 u_macro (
            .rclk      (clk),
            .wclk      (clk),
            .ren_in    (macro_ren),
            .raddr_in  (rd_addr_padded[MACRO_ADDR_W-1:0]),
            .rdata_out (macro_rdata),
            .wen_in    (macro_wen),
            .waddr_in  (wr_addr_padded[MACRO_ADDR_W-1:0]),
            .wdata_in  (macro_wdata),
            .wmask_in  ('1)
          );
        end
      end
    end

    // Select the row of the last read
    if (ROWS > 1) begin : g_read_row
      assign read_word = macro_rd_data[read_row_q];
    end else begin : g_read_one
      assign read_word = macro_rd_data[0];
    end

    // Hold the last read word; the macro output is valid only after a read
    always_ff @(posedge clk) begin
      read_q <= rd_en;
      if (rd_en) begin
        read_row_q <= rd_row;
      end
      if (read_q) begin
        hold_q <= read_word[WIDTH-1:0];
      end
    end

    assign rd_data = read_q ? read_word[WIDTH-1:0] : hold_q;
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    // Write a whole word, read a whole word
    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data <= mem_q[rd_addr];
      end
    end
  end

endmodule
