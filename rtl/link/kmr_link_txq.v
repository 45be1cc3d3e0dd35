module kmr_link_txq #(
    parameter WIDTH = 64,
    parameter DEPTH = 4
) (
    input clk,
    input rst,

    input s_valid,
    output s_ready,
    input [WIDTH-1:0] s_data,

    output [WIDTH-1:0] m_head,
    output [WIDTH-1:0] m_second,
    output m_has_one,
    output m_has_two,
    input [1:0] s_pop
);

  localparam POINTER_W = $clog2(DEPTH);
  localparam COUNT_W = POINTER_W + 1;
  localparam [COUNT_W-1:0] DEPTH_COUNT = DEPTH;
  localparam [COUNT_W-1:0] ONE = 1;
  localparam [COUNT_W-1:0] TWO = 2;
  localparam [COUNT_W-1:0] THREE = 3;
  localparam [31:0] TWO_STEP = 2 % DEPTH;
  localparam [POINTER_W-1:0] POINTER_ONE = 1;
  localparam [POINTER_W-1:0] POINTER_TWO = TWO_STEP[POINTER_W-1:0];

  reg [WIDTH-1:0] storage_reg[0:DEPTH-1];
  reg [POINTER_W-1:0] write_pointer_reg;
  reg [POINTER_W-1:0] read_pointer_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [1:0] popped_reg;
  reg ready_reg;
  reg has_one_reg;
  reg has_two_reg;
  reg ready_next;
  reg has_one_next;
  reg has_two_next;

  wire push;
  wire [POINTER_W-1:0] second_pointer;
  wire [COUNT_W-1:0] count;

  assign s_ready = ready_reg;
  assign push = s_valid & ready_reg;
  assign second_pointer = read_pointer_reg + POINTER_ONE;
  assign m_head = storage_reg[read_pointer_reg];
  assign m_second = storage_reg[second_pointer];
  assign m_has_one = has_one_reg;
  assign m_has_two = has_two_reg;

  // The pops of a cycle are taken off the count in the next one, so the late pop count only picks
  // among flags prepared from registers.
  assign count = count_reg + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 2) {1'b0}}, popped_reg};

  always @* begin
    case (s_pop)
      2'd1: begin
        ready_next   = 1'b1;
        has_one_next = count > ONE;
        has_two_next = count > TWO;
      end
      2'd2: begin
        ready_next   = 1'b1;
        has_one_next = count > TWO;
        has_two_next = {1'b0, count} > {1'b0, THREE};
      end
      default: begin
        ready_next   = count != DEPTH_COUNT;
        has_one_next = count != {COUNT_W{1'b0}};
        has_two_next = count > ONE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      write_pointer_reg <= {POINTER_W{1'b0}};
      read_pointer_reg <= {POINTER_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      popped_reg <= 2'd0;
      ready_reg <= 1'b1;
      has_one_reg <= 1'b0;
      has_two_reg <= 1'b0;
    end else begin
      if (push) begin
        write_pointer_reg <= write_pointer_reg + POINTER_ONE;
      end
      if (s_pop == 2'd1) begin
        read_pointer_reg <= read_pointer_reg + POINTER_ONE;
      end else if (s_pop == 2'd2) begin
        read_pointer_reg <= read_pointer_reg + POINTER_TWO;
      end
      count_reg   <= count;
      popped_reg  <= s_pop;
      ready_reg   <= ready_next;
      has_one_reg <= has_one_next;
      has_two_reg <= has_two_next;
    end
  end

  always @(posedge clk) begin
    if (push) begin
      storage_reg[write_pointer_reg] <= s_data;
    end
  end

endmodule
