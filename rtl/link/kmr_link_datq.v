module kmr_link_datq #(
    parameter WIDTH = 282,
    parameter DEPTH = 64
) (
    input clk,
    input rst,

    input s_valid,
    input [WIDTH-1:0] s_data,

    output m_valid,
    input m_ready,
    output [WIDTH-1:0] m_data
);

  localparam POINTER_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [POINTER_W-1:0] POINTER_ONE = 1;

  reg [POINTER_W-1:0] write_pointer_reg;
  reg [POINTER_W-1:0] read_pointer_reg;
  reg [COUNT_W-1:0] count_reg;
  reg pending_reg;
  reg [1:0] held_reg;
  reg [1:0] held_next;
  reg [WIDTH-1:0] head_reg;
  reg [WIDTH-1:0] tail_reg;

  wire pop;
  wire read;
  wire [WIDTH-1:0] read_data;
  wire [2:0] committed;

  // two output registers cover the read latency of the ram at one beat per cycle
  assign m_valid = held_reg != 2'd0;
  assign m_data = head_reg;
  assign pop = m_valid & m_ready;
  assign committed = {1'b0, held_reg} + {2'd0, pending_reg} - {2'd0, pop};
  assign read = (count_reg != {COUNT_W{1'b0}}) & (committed < 3'd2);

  always @* begin
    held_next = held_reg;
    if (pending_reg & ~pop) begin
      held_next = held_reg + 2'd1;
    end else if (~pending_reg & pop) begin
      held_next = held_reg - 2'd1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      write_pointer_reg <= {POINTER_W{1'b0}};
      read_pointer_reg <= {POINTER_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      pending_reg <= 1'b0;
      held_reg <= 2'd0;
    end else begin
      if (s_valid) begin
        write_pointer_reg <= write_pointer_reg + POINTER_ONE;
      end
      if (read) begin
        read_pointer_reg <= read_pointer_reg + POINTER_ONE;
      end
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, s_valid} - {{(COUNT_W - 1) {1'b0}}, read};
      pending_reg <= read;
      held_reg <= held_next;
    end
  end

  // output registers, the ram data lands behind the beats already held
  always @(posedge clk) begin
    if (pop && held_reg == 2'd2) begin
      head_reg <= tail_reg;
    end else if (pending_reg && (held_reg == 2'd0 || (held_reg == 2'd1 && pop))) begin
      head_reg <= read_data;
    end
    if (pending_reg && held_reg == 2'd1 && !pop) begin
      tail_reg <= read_data;
    end
  end

  kmr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_storage (
      .clk(clk),
      .rst(rst),
      .s_read(read),
      .s_read_address(read_pointer_reg),
      .m_read_data(read_data),
      .s_write(s_valid),
      .s_write_address(write_pointer_reg),
      .s_write_data(s_data)
  );

endmodule
