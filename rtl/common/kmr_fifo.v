module kmr_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter OUTPUT_REG = 0
) (
    input clk,
    input rst,

    input s_valid,
    output s_ready,
    input [WIDTH-1:0] s_data,

    output m_valid,
    input m_ready,
    output [WIDTH-1:0] m_data,

    output [$clog2(DEPTH+1)-1:0] count,
    output full,
    output empty
);

  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam POINTER_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam DEPTH_LAST = DEPTH - 1;
  localparam [COUNT_W-1:0] DEPTH_COUNT = DEPTH[COUNT_W-1:0];
  localparam [COUNT_W-1:0] ONE_COUNT = 1;
  localparam [POINTER_W-1:0] LAST_SLOT = DEPTH_LAST[POINTER_W-1:0];

  reg [WIDTH-1:0] storage_reg[0:DEPTH-1];
  reg [POINTER_W-1:0] write_pointer_reg;
  reg [POINTER_W-1:0] write_pointer_next;
  reg [POINTER_W-1:0] read_pointer_reg;
  reg [POINTER_W-1:0] read_pointer_next;
  reg [POINTER_W-1:0] read_pointer_plus_one;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg full_reg;
  reg full_next;
  reg empty_reg;
  reg empty_next;

  wire push;
  wire pop;

  // a pop frees the slot for a push in the same cycle, so s_ready follows m_ready when full
  assign s_ready = ~rst & (~full_reg | m_ready);
  assign m_valid = ~rst & ~empty_reg;
  assign push = s_valid & s_ready;
  assign pop = m_valid & m_ready;

  assign count = count_reg;
  assign full = full_reg;
  assign empty = empty_reg;

  // pointers and occupancy
  always @* begin
    read_pointer_plus_one = read_pointer_reg + 1'b1;
    if (read_pointer_reg == LAST_SLOT) begin
      read_pointer_plus_one = {POINTER_W{1'b0}};
    end
    read_pointer_next  = pop ? read_pointer_plus_one : read_pointer_reg;

    write_pointer_next = write_pointer_reg;
    if (push) begin
      write_pointer_next = write_pointer_reg + 1'b1;
      if (write_pointer_reg == LAST_SLOT) begin
        write_pointer_next = {POINTER_W{1'b0}};
      end
    end

    count_next = count_reg;
    full_next  = full_reg;
    empty_next = empty_reg;
    if (push & ~pop) begin
      count_next = count_reg + 1'b1;
      full_next  = count_reg == DEPTH_COUNT - 1'b1;
      empty_next = 1'b0;
    end else if (pop & ~push) begin
      count_next = count_reg - 1'b1;
      full_next  = 1'b0;
      empty_next = count_reg == ONE_COUNT;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      write_pointer_reg <= {POINTER_W{1'b0}};
      read_pointer_reg <= {POINTER_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      full_reg <= 1'b0;
      empty_reg <= 1'b1;
    end else begin
      write_pointer_reg <= write_pointer_next;
      read_pointer_reg <= read_pointer_next;
      count_reg <= count_next;
      full_reg <= full_next;
      empty_reg <= empty_next;
    end
  end

  // storage
  always @(posedge clk) begin
    if (push) begin
      storage_reg[write_pointer_reg] <= s_data;
    end
  end

  // output
  generate
    if (OUTPUT_REG != 0) begin : g_output_reg
      reg [WIDTH-1:0] head_reg;
      reg [WIDTH-1:0] head_next;

      // refill the head copy from the next slot, or from s_data when that slot is written now
      always @* begin
        if (pop) begin
          head_next = push && write_pointer_reg == read_pointer_plus_one ? s_data
              : storage_reg[read_pointer_plus_one];
        end else begin
          head_next = empty_reg ? s_data : head_reg;
        end
      end

      always @(posedge clk) begin
        head_reg <= head_next;
      end

      assign m_data = head_reg;
    end else begin : g_output_mux
      assign m_data = storage_reg[read_pointer_reg];
    end
  endgenerate

endmodule
