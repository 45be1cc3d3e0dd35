`include "kmr_defs.vh"

module kmr_sf_forward #(
    parameter WAYS   = `KMR_SF_WAYS,
    parameter DATA_W = `KMR_SF_DATA_W
) (
    input [WAYS*DATA_W-1:0] s_array_data,
    input [WAYS-1:0] s_array_corrected,
    input [WAYS-1:0] s_array_uncorrectable,

    input s_image_valid,
    input [WAYS*DATA_W-1:0] s_image_data,
    input [WAYS-1:0] s_image_bad,

    input [WAYS-1:0] s_queue_valid,
    input [WAYS*DATA_W-1:0] s_queue_mask,
    input [WAYS*DATA_W-1:0] s_queue_value,

    input [  WAYS-1:0] s_build_hit,
    input [DATA_W-1:0] s_build_mask,
    input [DATA_W-1:0] s_build_value,

    output [WAYS*DATA_W-1:0] m_data,
    output [WAYS-1:0] m_corrected,
    output [WAYS-1:0] m_uncorrectable,
    output [WAYS-1:0] m_bad
);

  localparam [1:0] STATE_INVALID = `KMR_SF_ST_INV;

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      wire [DATA_W-1:0] base;
      wire base_corrected;
      wire base_uncorrectable;
      wire base_marked;
      wire [DATA_W-1:0] queue_mask;
      wire [DATA_W-1:0] queue_value;
      wire queue_applies;
      wire [DATA_W-1:0] queued;
      wire queued_corrected;
      wire queued_uncorrectable;
      wire queued_marked;
      wire build_applies;
      wire [DATA_W-1:0] built;

      // youngest whole-set image, else the array read
      assign base = s_image_valid ? s_image_data[way*DATA_W+:DATA_W] : s_array_data[way*DATA_W+:DATA_W];
      assign base_corrected = ~s_image_valid & s_array_corrected[way];
      assign base_uncorrectable = ~s_image_valid & s_array_uncorrectable[way];
      assign base_marked = s_image_valid ? s_image_bad[way] : &s_array_data[way*DATA_W+:DATA_W];

      // queued write, then the write of the build stage
      assign queue_mask = s_queue_mask[way*DATA_W+:DATA_W];
      assign queue_value = s_queue_value[way*DATA_W+:DATA_W];
      assign queue_applies = s_queue_valid[way] & ((&queue_mask)
          | ~base_uncorrectable & ~base_marked & (base[DATA_W-1:DATA_W-2] != STATE_INVALID));
      assign queued = queue_applies ? base & ~queue_mask | queue_value & queue_mask : base;
      assign queued_corrected = base_corrected & ~queue_applies;
      assign queued_uncorrectable = base_uncorrectable & ~queue_applies;
      assign queued_marked = queue_applies ? &queued : base_marked;

      assign build_applies = s_build_hit[way] & ((&s_build_mask)
          | ~queued_uncorrectable & ~queued_marked & (queued[DATA_W-1:DATA_W-2] != STATE_INVALID));
      assign built = build_applies ? queued & ~s_build_mask | s_build_value & s_build_mask : queued;

      assign m_data[way*DATA_W+:DATA_W] = built;
      assign m_corrected[way] = queued_corrected & ~build_applies;
      assign m_uncorrectable[way] = queued_uncorrectable & ~build_applies;
      assign m_bad[way] = queued_uncorrectable & ~build_applies | (build_applies ? &built : queued_marked);
    end
  endgenerate

endmodule
