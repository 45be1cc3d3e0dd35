`include "kmr_defs.vh"

module kmr_link_switch_queue #(
    parameter WIDTH = `KMR_LMSG_W,
    parameter DEPTH = `KMR_LINK_REQ_CREDITS
) (
    input clk,
    input rst,

    input s_down,

    input s_valid,
    output s_ready,
    input [`KMR_SLICE_W-1:0] s_slice,
    input [WIDTH-1:0] s_data,

    output [`KMR_SLICES-1:0] m_valid,
    input [`KMR_SLICES-1:0] m_ready,
    output [`KMR_SLICES*WIDTH-1:0] m_data
);

  localparam SLICES = `KMR_SLICES;
  localparam SLICE_W = `KMR_SLICE_W;
  localparam POINTER_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam HEAD_DEPTH = 3;
  localparam HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH;
  localparam [HEAD_COUNT_W:0] HEAD_LIMIT = HEAD_DEPTH;

  // a down link drops everything it still holds, and stays down until rst
  wire clear;

  assign clear = rst | s_down;

  // one region of DEPTH rows per slice
  reg [SLICES*POINTER_W-1:0] write_pointer_reg;
  reg [SLICES*POINTER_W-1:0] read_pointer_reg;
  reg [SLICES*COUNT_W-1:0] count_reg;
  reg [SLICES-1:0] full_reg;
  reg [SLICES-1:0] in_flight_reg;

  wire [SLICES-1:0] head_valid;
  wire [SLICES*HEAD_COUNT_W-1:0] head_count;
  wire [SLICES-1:0] eligible;
  wire read_valid;
  wire [SLICES-1:0] read_grant;
  wire [SLICE_W-1:0] read_slice;
  wire push;
  wire [SLICES-1:0] push_here;
  wire [SLICES-1:0] read_here;

  assign s_ready = ~clear & ~full_reg[s_slice];
  assign push = s_valid & s_ready;

  // read one region per cycle, only while its head buffer has room for the read in flight
  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_eligible
      localparam [SLICE_W-1:0] THIS_SLICE = slice;

      wire [HEAD_COUNT_W:0] committed;

      assign committed = {1'b0, head_count[slice*HEAD_COUNT_W+:HEAD_COUNT_W]}
          + {{HEAD_COUNT_W{1'b0}}, in_flight_reg[slice]};
      assign eligible[slice] = ~clear & (count_reg[slice*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}})
          & (committed < HEAD_LIMIT);
      assign push_here[slice] = push & (s_slice == THIS_SLICE);
      assign read_here[slice] = read_valid & read_grant[slice];
    end
  endgenerate

  kmr_rr_arb #(
      .N(SLICES)
  ) u_arb (
      .clk(clk),
      .rst(rst),
      .s_request(eligible),
      .s_accept(1'b1),
      .m_valid(read_valid),
      .m_grant(read_grant),
      .m_index(read_slice)
  );

  // pointers and counts
  always @(posedge clk) begin : b_regions
    integer index;

    if (clear) begin
      write_pointer_reg <= {SLICES * POINTER_W{1'b0}};
      read_pointer_reg <= {SLICES * POINTER_W{1'b0}};
      count_reg <= {SLICES * COUNT_W{1'b0}};
      full_reg <= {SLICES{1'b0}};
      in_flight_reg <= {SLICES{1'b0}};
    end else begin
      for (index = 0; index < SLICES; index = index + 1) begin
        if (push_here[index]) begin
          write_pointer_reg[index*POINTER_W+:POINTER_W] <=
              write_pointer_reg[index*POINTER_W+:POINTER_W] + 1'b1;
        end
        if (read_here[index]) begin
          read_pointer_reg[index*POINTER_W+:POINTER_W] <=
              read_pointer_reg[index*POINTER_W+:POINTER_W] + 1'b1;
        end
        if (push_here[index] & ~read_here[index]) begin
          count_reg[index*COUNT_W+:COUNT_W] <= count_reg[index*COUNT_W+:COUNT_W] + 1'b1;
          full_reg[index] <= count_reg[index*COUNT_W+:COUNT_W] == FULL_COUNT - 1'b1;
        end else if (read_here[index] & ~push_here[index]) begin
          count_reg[index*COUNT_W+:COUNT_W] <= count_reg[index*COUNT_W+:COUNT_W] - 1'b1;
          full_reg[index] <= 1'b0;
        end
      end
      in_flight_reg <= read_here;
    end
  end

  // storage, a region is never read and written at one row in one cycle because a full region takes
  // no write and an empty one no read
  wire [WIDTH-1:0] read_data;

  kmr_ram_1r1w #(
      .DEPTH(SLICES * DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .rst(rst),
      .s_read(read_valid),
      .s_read_address({read_slice, read_pointer_reg[read_slice*POINTER_W+:POINTER_W]}),
      .m_read_data(read_data),
      .s_write(push),
      .s_write_address({s_slice, write_pointer_reg[s_slice*POINTER_W+:POINTER_W]}),
      .s_write_data(s_data)
  );

  // head buffers, which always have room for the data of a read in flight
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_head
      wire room;
      wire full;
      wire empty;
      wire unused_state;

      kmr_fifo #(
          .WIDTH(WIDTH),
          .DEPTH(HEAD_DEPTH)
      ) u_head (
          .clk(clk),
          .rst(clear),
          .s_valid(in_flight_reg[slice]),
          .s_ready(room),
          .s_data(read_data),
          .m_valid(head_valid[slice]),
          .m_ready(m_ready[slice]),
          .m_data(m_data[slice*WIDTH+:WIDTH]),
          .count(head_count[slice*HEAD_COUNT_W+:HEAD_COUNT_W]),
          .full(full),
          .empty(empty)
      );

      assign unused_state = ^{room, full, empty};
    end
  endgenerate

  assign m_valid = head_valid;

endmodule
