`include "kmr_defs.vh"

module kmr_ltt_select #(
    parameter ENTRIES = `KMR_LTT_ENTRIES,
    parameter WIDTH   = 1
) (
    input [ENTRIES-1:0] s_one_hot,
    input [ENTRIES*WIDTH-1:0] s_vector,
    output [WIDTH-1:0] m_value
);

  // fields of the one selected entry, merged by an OR over the masked entries
  reg [WIDTH-1:0] value;

  always @* begin : b_select
    integer entry;

    value = {WIDTH{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      value = value | (s_vector[entry*WIDTH+:WIDTH] & {WIDTH{s_one_hot[entry]}});
    end
  end

  assign m_value = value;

endmodule
