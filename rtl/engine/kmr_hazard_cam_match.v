`include "kmr_defs.vh"

module kmr_hazard_cam_match #(
    parameter ENTRIES = `KMR_LTT_ENTRIES,
    parameter LINE_W  = `KMR_LINE_W
) (
    input [ENTRIES-1:0] s_valid,
    input [ENTRIES*LINE_W-1:0] s_lines,
    input [LINE_W-1:0] s_line,
    output [ENTRIES-1:0] m_match
);

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      assign m_match[entry] = s_valid[entry] & (s_lines[entry*LINE_W+:LINE_W] == s_line);
    end
  endgenerate

endmodule
