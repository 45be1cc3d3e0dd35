`include "kmr_defs.vh"

module kmr_dbuf #(
    parameter ENTRIES = `KMR_DBUF_ENGINE_LINES,
    parameter BANKS   = 4,
    parameter STAGE   = 16
) (
    input clk,
    input rst,

    input [1:0] s_write_valid,
    output s_write_ready,
    input [2*$clog2(ENTRIES)-1:0] s_write_entry,
    input [1:0] s_write_beat,
    input [2*`KMR_BEAT_W-1:0] s_write_data,
    input [1:0] s_write_poison,

    input [1:0] s_read_valid,
    input [2*$clog2(ENTRIES)-1:0] s_read_entry,
    input [1:0] s_read_beat,
    output [1:0] m_read_valid,
    output [2*`KMR_BEAT_W-1:0] m_read_data,
    output [1:0] m_read_poison
);

  localparam ENTRY_W = $clog2(ENTRIES);

  wire [1:0] stage_ready;
  wire [1:0] write_valid;
  wire [1:0] read_valid;

  // both copies take every write, so both need two free slots. A bank drains one staged beat in every
  // cycle its copy's read leaves it free, so staging fills only while writes crowd into one bank.
  assign s_write_ready = &stage_ready & ~rst;
  assign write_valid = s_write_valid & {2{s_write_ready}};
  assign read_valid = s_read_valid & {2{~rst}};

  // one copy per read port keeps reads free of bank conflicts
  genvar port;
  generate
    for (port = 0; port < 2; port = port + 1) begin : g_copy
      kmr_dbuf_copy #(
          .ENTRIES(ENTRIES),
          .BANKS  (BANKS),
          .STAGE  (STAGE)
      ) u_copy (
          .clk(clk),
          .rst(rst),
          .s_write_valid(write_valid),
          .s_write_entry(s_write_entry),
          .s_write_beat(s_write_beat),
          .s_write_data(s_write_data),
          .s_write_poison(s_write_poison),
          .m_stage_ready(stage_ready[port]),
          .s_read_valid(read_valid[port]),
          .s_read_entry(s_read_entry[port*ENTRY_W+:ENTRY_W]),
          .s_read_beat(s_read_beat[port]),
          .m_read_valid(m_read_valid[port]),
          .m_read_data(m_read_data[port*`KMR_BEAT_W+:`KMR_BEAT_W]),
          .m_read_poison(m_read_poison[port])
      );
    end
  endgenerate

endmodule
