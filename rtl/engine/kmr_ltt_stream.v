`include "kmr_defs.vh"

module kmr_ltt_stream #(
    parameter ENTRIES = `KMR_LTT_ENTRIES,
    parameter WIDTH   = 1
) (
    input clk,
    input rst,

    // entries with a message due, and the fields of every entry
    input [ENTRIES-1:0] s_request,
    input [ENTRIES*WIDTH-1:0] s_fields,
    output m_sent,
    output [$clog2(ENTRIES)-1:0] m_pick,

    // registered message
    output m_valid,
    input m_ready,
    output [$clog2(ENTRIES)-1:0] m_index,
    output [WIDTH-1:0] m_fields
);

  localparam INDEX_W = $clog2(ENTRIES);

  wire any;
  wire [ENTRIES-1:0] grant;
  wire [INDEX_W-1:0] pick;
  wire [WIDTH-1:0] fields;
  wire load;
  reg valid_reg;
  reg [INDEX_W-1:0] index_reg;
  reg [WIDTH-1:0] fields_reg;

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_arb (
      .clk(clk),
      .rst(rst),
      .s_request(s_request),
      .s_accept(load),
      .m_valid(any),
      .m_grant(grant),
      .m_index(pick)
  );

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (WIDTH)
  ) u_select (
      .s_one_hot(grant),
      .s_vector (s_fields),
      .m_value  (fields)
  );

  assign load = any & (~valid_reg | m_ready);

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
    end else if (load) begin
      valid_reg <= 1'b1;
    end else if (m_ready) begin
      valid_reg <= 1'b0;
    end
    if (load) begin
      index_reg  <= pick;
      fields_reg <= fields;
    end
  end

  assign m_sent   = load;
  assign m_pick   = pick;
  assign m_valid  = valid_reg;
  assign m_index  = index_reg;
  assign m_fields = fields_reg;

endmodule
