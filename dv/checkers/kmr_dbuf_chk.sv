module kmr_dbuf_chk #(
    parameter int ENTRIES = 96
) (
    input logic clk,
    input logic rst,

    input logic [1:0] s_write_valid,
    input logic s_write_ready,
    input logic [2*$clog2(ENTRIES)-1:0] s_write_entry,
    input logic [1:0] s_write_beat,
    input logic [2*256-1:0] s_write_data,
    input logic [1:0] s_write_poison,

    input logic [1:0] s_read_valid,
    input logic [2*$clog2(ENTRIES)-1:0] s_read_entry,
    input logic [1:0] s_read_beat,
    input logic [1:0] m_read_valid,
    input logic [2*256-1:0] m_read_data,
    input logic [1:0] m_read_poison
);

  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int LATENCY = 2;

  a_no_write_in_reset :
  assert property (@(posedge clk) rst |-> !s_write_ready);

  logic [1:0][ENTRY_W:0] read_address;
  logic [1:0][ENTRY_W:0] write_address;
  logic [1:0] youngest;

  // port 1 keeps the beat when both ports write it in one cycle
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      read_address[port]  = {s_read_entry[port*ENTRY_W+:ENTRY_W], s_read_beat[port]};
      write_address[port] = {s_write_entry[port*ENTRY_W+:ENTRY_W], s_write_beat[port]};
    end
    youngest[0] = s_write_valid[0] && s_write_ready && !(s_write_valid[1] && write_address[1] == write_address[0]);
    youngest[1] = s_write_valid[1] && s_write_ready;
  end

  genvar port;
  genvar writer;
  generate
    for (port = 0; port < 2; port++) begin : g_port

      a_entry_in_range :
      assert property (@(posedge clk) disable iff (rst)
          s_read_valid[port] |-> 32'(s_read_entry[port*ENTRY_W+:ENTRY_W]) < ENTRIES);
      a_write_entry_in_range :
      assert property (@(posedge clk) disable iff (rst)
          s_write_valid[port] |-> 32'(s_write_entry[port*ENTRY_W+:ENTRY_W]) < ENTRIES);

      // fixed latency
      a_read_latency :
      assert property (@(posedge clk) disable iff (rst) s_read_valid[port] |-> ##LATENCY m_read_valid[port]);
      a_read_only_issued :
      assert property (@(posedge clk) disable iff (rst) m_read_valid[port] |-> $past(
          s_read_valid[port], LATENCY
      ));

      // a read in the cycle after a write of its beat returns that write, from staging
      for (writer = 0; writer < 2; writer++) begin : g_writer
        a_read_after_write :
        assert property (@(posedge clk) disable iff (rst)
            youngest[writer] ##1 (s_read_valid[port] && read_address[port] == $past(
            write_address[writer]
        )) |-> ##LATENCY(m_read_data[port*256+:256] == $past(
            s_write_data[writer*256+:256], LATENCY + 1
        ) && m_read_poison[port] == $past(
            s_write_poison[writer], LATENCY + 1
        )));
      end
    end
  endgenerate

endmodule

bind kmr_dbuf kmr_dbuf_chk #(
    .ENTRIES(ENTRIES)
) u_kmr_dbuf_chk (
    .clk(clk),
    .rst(rst),
    .s_write_valid(s_write_valid),
    .s_write_ready(s_write_ready),
    .s_write_entry(s_write_entry),
    .s_write_beat(s_write_beat),
    .s_write_data(s_write_data),
    .s_write_poison(s_write_poison),
    .s_read_valid(s_read_valid),
    .s_read_entry(s_read_entry),
    .s_read_beat(s_read_beat),
    .m_read_valid(m_read_valid),
    .m_read_data(m_read_data),
    .m_read_poison(m_read_poison)
);
