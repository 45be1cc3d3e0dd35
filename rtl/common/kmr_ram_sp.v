module kmr_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input clk,
    input rst,

    input s_read,
    input s_write,
    input [(DEPTH > 1 ? $clog2(DEPTH) : 1)-1:0] s_address,
    input [WIDTH-1:0] s_write_data,

    output [WIDTH-1:0] m_read_data
);

  localparam ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam FLOP_BITS = 4096;

  `include "kmr_ram_macros.vh"

  localparam MACRO = best_macro(MACRO_256X256, MACRO_64X28, DEPTH, WIDTH);
  localparam MACRO_DEPTH = macro_depth(MACRO);
  localparam MACRO_WIDTH = macro_width(MACRO);
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam LINE_W = COLUMNS * MACRO_WIDTH;

  generate
    if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops
      reg [WIDTH-1:0] storage_reg[0:DEPTH-1];
      reg [WIDTH-1:0] read_data_reg;

      // accesses are dropped during reset
      always @(posedge clk) begin
        if (s_write & ~rst) begin
          storage_reg[s_address] <= s_write_data;
        end
        if (s_read & ~rst) begin
          read_data_reg <= storage_reg[s_address];
        end
      end

      assign m_read_data = read_data_reg;
    end else begin : g_macros
      wire access;
      wire [MACRO_ADDR_W-1:0] macro_address;
      wire [ROW_W-1:0] row;
      wire [LINE_W-1:0] write_line;
      wire [ROWS*LINE_W-1:0] read_lines;
      wire [LINE_W-1:0] read_line;

      // accesses are dropped during reset
      assign access = (s_read | s_write) & ~rst;

      // address split
      if (ROWS > 1) begin : g_row_address
        assign macro_address = s_address[MACRO_ADDR_W-1:0];
        assign row = s_address[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W < MACRO_ADDR_W) begin : g_short_address
        assign macro_address = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, s_address};
        assign row = 1'b0;
      end else begin : g_full_address
        assign macro_address = s_address;
        assign row = 1'b0;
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
        wire enable;

        assign enable = access & (row == THIS_ROW);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          wire [MACRO_WIDTH-1:0] tile_write_data;
          wire [MACRO_WIDTH-1:0] tile_read_data;

          assign tile_write_data = write_line[column*MACRO_WIDTH+:MACRO_WIDTH];
          assign read_lines[(row_index*COLUMNS+column)*MACRO_WIDTH+:MACRO_WIDTH] = tile_read_data;

          if (MACRO == MACRO_256X256) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk(clk),
                .ce_in(enable),
                .we_in(s_write),
                .addr_in(macro_address),
                .wd_in(tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == MACRO_2048X39) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk(clk),
                .ce_in(enable),
                .we_in(s_write),
                .addr_in(macro_address),
                .wd_in(tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == MACRO_256X32) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk(clk),
                .ce_in(enable),
                .we_in(s_write),
                .addr_in(macro_address),
                .wd_in(tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == MACRO_256X34) begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk(clk),
                .ce_in(enable),
                .we_in(s_write),
                .addr_in(macro_address),
                .wd_in(tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == MACRO_128X64) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk(clk),
                .ce_in(enable),
                .we_in(s_write),
                .addr_in(macro_address),
                .wd_in(tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == MACRO_64X21) begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk(clk),
                .ce_in(enable),
                .we_in(s_write),
                .addr_in(macro_address),
                .wd_in(tile_write_data),
                .rd_out(tile_read_data)
            );
          end else if (MACRO == MACRO_64X25) begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk(clk),
                .ce_in(enable),
                .we_in(s_write),
                .addr_in(macro_address),
                .wd_in(tile_write_data),
                .rd_out(tile_read_data)
            );
          end else begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk(clk),
                .ce_in(enable),
                .we_in(s_write),
                .addr_in(macro_address),
                .wd_in(tile_write_data),
                .rd_out(tile_read_data)
            );
          end
        end
      end

      // read row select
      if (ROWS > 1) begin : g_read_row
        reg [ROW_W-1:0] read_row_reg;

        always @(posedge clk) begin
          if (s_read & ~rst) begin
            read_row_reg <= row;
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
