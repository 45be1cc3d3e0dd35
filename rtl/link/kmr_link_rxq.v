module kmr_link_rxq #(
    parameter WIDTH = 64,
    parameter DEPTH = 32,
    parameter SLOTS = 5
) (
    input clk,
    input rst,

    input [SLOTS-1:0] s_write,
    input [3*SLOTS-1:0] s_rank,
    input [2:0] s_count,
    input [SLOTS*WIDTH-1:0] s_data,

    output m_valid,
    input m_ready,
    output [WIDTH-1:0] m_data
);

  // eight banks take the up to five writes of one flit, one each
  localparam BANKS = 8;
  localparam BANK_W = 3;
  localparam ROWS = DEPTH / BANKS;
  localparam ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam POINTER_W = BANK_W + ROW_W;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [ROW_W-1:0] ROW_ONE = 1;
  localparam [31:0] ROWS_LAST = ROWS - 1;
  localparam [ROW_W-1:0] ROW_LAST = ROWS_LAST[ROW_W-1:0];

  reg [BANK_W-1:0] write_bank_reg;
  reg [ROW_W-1:0] write_row_reg;
  reg [BANK_W-1:0] read_bank_reg;
  reg [ROW_W-1:0] read_row_reg;
  reg [COUNT_W-1:0] count_reg;
  reg out_valid_reg;
  reg [WIDTH-1:0] out_data_reg;

  wire load;
  wire [BANKS*WIDTH-1:0] bank_heads;
  wire [POINTER_W-1:0] write_sum;
  wire [POINTER_W-1:0] read_sum;

  assign m_valid = out_valid_reg;
  assign m_data = out_data_reg;
  assign load = (count_reg != {COUNT_W{1'b0}}) & (~out_valid_reg | m_ready);

  // the row index wraps at ROWS, which need not be a power of two
  function [ROW_W-1:0] row_step;
    input [ROW_W-1:0] row;
    begin
      row_step = row == ROW_LAST ? {ROW_W{1'b0}} : row + ROW_ONE;
    end
  endfunction

  assign write_sum = {{ROW_W{1'b0}}, write_bank_reg} + {{(POINTER_W - 3) {1'b0}}, s_count};
  assign read_sum  = {{ROW_W{1'b0}}, read_bank_reg} + {{(POINTER_W - 1) {1'b0}}, load};

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_W-1:0] THIS_BANK = bank;
      reg [WIDTH-1:0] storage_reg[0:ROWS-1];
      reg [SLOTS-1:0] hit;
      reg [WIDTH-1:0] data;
      wire [ROW_W-1:0] row;
      integer slot;

      // the slot whose place lands in this bank
      always @* begin
        data = {WIDTH{1'b0}};
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
          hit[slot] = s_write[slot] & (write_bank_reg + s_rank[3*slot+:3] == THIS_BANK);
          data = data | (s_data[slot*WIDTH+:WIDTH] & {WIDTH{hit[slot]}});
        end
      end

      // banks below the write bank are reached after the wrap into the next row
      if (bank == 0) begin : g_first
        assign row = write_bank_reg != THIS_BANK ? row_step(write_row_reg) : write_row_reg;
      end else if (bank == BANKS - 1) begin : g_last
        assign row = write_row_reg;
      end else begin : g_other
        assign row = THIS_BANK < write_bank_reg ? row_step(write_row_reg) : write_row_reg;
      end

      always @(posedge clk) begin
        if (|hit) begin
          storage_reg[row] <= data;
        end
      end

      assign bank_heads[bank*WIDTH+:WIDTH] = storage_reg[read_row_reg];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      write_bank_reg <= {BANK_W{1'b0}};
      write_row_reg <= {ROW_W{1'b0}};
      read_bank_reg <= {BANK_W{1'b0}};
      read_row_reg <= {ROW_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      out_valid_reg <= 1'b0;
    end else begin
      write_bank_reg <= write_sum[BANK_W-1:0];
      if (write_sum[BANK_W]) begin
        write_row_reg <= row_step(write_row_reg);
      end
      read_bank_reg <= read_sum[BANK_W-1:0];
      if (read_sum[BANK_W]) begin
        read_row_reg <= row_step(read_row_reg);
      end
      count_reg <= count_reg + {{(COUNT_W - 3) {1'b0}}, s_count} - {{(COUNT_W - 1) {1'b0}}, load};
      if (load) begin
        out_valid_reg <= 1'b1;
      end else if (m_ready) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      out_data_reg <= bank_heads[read_bank_reg*WIDTH+:WIDTH];
    end
  end

endmodule
