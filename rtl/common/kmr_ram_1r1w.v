module kmr_ram_1r1w #(
    parameter DEPTH = 128,
    parameter WIDTH = 64,
    parameter FLOP_BITS = 4096
) (
    input clk,
    input rst,

    input s_read,
    input [(DEPTH > 1 ? $clog2(DEPTH) : 1)-1:0] s_read_address,
    output [WIDTH-1:0] m_read_data,

    input s_write,
    input [(DEPTH > 1 ? $clog2(DEPTH) : 1)-1:0] s_write_address,
    input [WIDTH-1:0] s_write_data
);

  localparam ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;

  `include "kmr_ram_macros.vh"

  localparam MACRO = best_macro(MACRO_RF_128X64, MACRO_RF_32X46, DEPTH, WIDTH);
  localparam MACRO_DEPTH = macro_depth(MACRO);
  localparam MACRO_WIDTH = macro_width(MACRO);
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam LINE_W = COLUMNS * MACRO_WIDTH;

  wire read;
  wire write;

  // accesses are dropped in reset, and a read of the address being written reads undefined data
  assign read  = s_read & ~rst;
  assign write = s_write & ~rst;

  generate
    if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops
      reg [WIDTH-1:0] storage_reg[0:DEPTH-1];
      reg [WIDTH-1:0] read_data_reg;

      always @(posedge clk) begin
        if (write) begin
          storage_reg[s_write_address] <= s_write_data;
        end
        if (read) begin
          read_data_reg <= storage_reg[s_read_address];
        end
      end

      assign m_read_data = read_data_reg;
    end else begin : g_macros
      wire [MACRO_ADDR_W-1:0] read_macro_address;
      wire [MACRO_ADDR_W-1:0] write_macro_address;
      wire [ROW_W-1:0] read_row;
      wire [ROW_W-1:0] write_row;
      wire [LINE_W-1:0] write_line;
      wire [ROWS*LINE_W-1:0] read_lines;
      wire [LINE_W-1:0] read_line;

      // address split
      if (ROWS > 1) begin : g_row_address
        assign read_macro_address = s_read_address[MACRO_ADDR_W-1:0];
        assign write_macro_address = s_write_address[MACRO_ADDR_W-1:0];
        assign read_row = s_read_address[ADDR_W-1:MACRO_ADDR_W];
        assign write_row = s_write_address[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W < MACRO_ADDR_W) begin : g_short_address
        assign read_macro_address = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, s_read_address};
        assign write_macro_address = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, s_write_address};
        assign read_row = 1'b0;
        assign write_row = 1'b0;
      end else begin : g_full_address
        assign read_macro_address = s_read_address;
        assign write_macro_address = s_write_address;
        assign read_row = 1'b0;
        assign write_row = 1'b0;
      end

      if (LINE_W > WIDTH) begin : g_pad
        assign write_line = {{(LINE_W - WIDTH) {1'b0}}, s_write_data};
      end else begin : g_no_pad
        assign write_line = s_write_data;
      end

      // tiles
      genvar row_index;
      genvar column;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        localparam [ROW_W-1:0] THIS_ROW = row_index;
        wire read_enable;
        wire write_enable;

        assign read_enable  = read & (read_row == THIS_ROW);
        assign write_enable = write & (write_row == THIS_ROW);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          wire [MACRO_WIDTH-1:0] tile_write_data;
          wire [MACRO_WIDTH-1:0] tile_read_data;

          assign tile_write_data = write_line[column*MACRO_WIDTH+:MACRO_WIDTH];
          assign read_lines[(row_index*COLUMNS+column)*MACRO_WIDTH+:MACRO_WIDTH] = tile_read_data;

          if (MACRO == MACRO_RF_128X64) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk(clk),
                .ren_in(read_enable),
                .raddr_in(read_macro_address),
                .rdata_out(tile_read_data),
                .wclk(clk),
                .wen_in(write_enable),
                .waddr_in(write_macro_address),
                .wdata_in(tile_write_data),
                .wmask_in({MACRO_WIDTH{1'b1}})
            );
          end else if (MACRO == MACRO_RF_64X64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk(clk),
                .ren_in(read_enable),
                .raddr_in(read_macro_address),
                .rdata_out(tile_read_data),
                .wclk(clk),
                .wen_in(write_enable),
                .waddr_in(write_macro_address),
                .wdata_in(tile_write_data),
                .wmask_in({MACRO_WIDTH{1'b1}})
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk(clk),
                .ren_in(read_enable),
                .raddr_in(read_macro_address),
                .rdata_out(tile_read_data),
                .wclk(clk),
                .wen_in(write_enable),
                .waddr_in(write_macro_address),
                .wdata_in(tile_write_data),
                .wmask_in({MACRO_WIDTH{1'b1}})
            );
          end
        end
      end

      // read row select
      if (ROWS > 1) begin : g_read_row
        reg [ROW_W-1:0] read_row_reg;

        always @(posedge clk) begin
          if (read) begin
            read_row_reg <= read_row;
          end
        end

        assign read_line = read_lines[read_row_reg*LINE_W+:LINE_W];
      end else begin : g_single_row
        assign read_line = read_lines;
      end

      assign m_read_data = read_line[WIDTH-1:0];

      if (LINE_W > WIDTH) begin : g_unused_padding
        wire unused_padding;
        assign unused_padding = ^read_line[LINE_W-1:WIDTH];
      end
    end
  endgenerate

endmodule
