`include "kmr_defs.vh"

module kmr_set_array_read #(
    parameter WAYS   = `KMR_SF_WAYS,
    parameter DATA_W = `KMR_SF_DATA_W,
    parameter SETS   = `KMR_SF_SLICE_SETS,
    parameter BANKS  = `KMR_SF_BANKS,
    parameter STAGE  = 4
) (
    input clk,
    input rst,

    input s_valid,
    input [$clog2(SETS)-1:0] s_set,

    input [STAGE-1:0] stage_valid,
    input [STAGE*$clog2(SETS)-1:0] stage_sets,
    input [STAGE*WAYS*(DATA_W+7)-1:0] stage_lines,
    input intake_valid,
    input [$clog2(SETS)-1:0] intake_set,
    input [STAGE-1:0] intake_slot,

    input [BANKS*WAYS*(DATA_W+7)-1:0] bank_lines,

    output m_valid,
    output [WAYS*DATA_W-1:0] m_data,
    output [WAYS-1:0] m_corrected,
    output [WAYS-1:0] m_uncorrectable
);

  localparam CHECK_W = 7;
  localparam ENTRY_W = DATA_W + CHECK_W;
  localparam LINE_W = WAYS * ENTRY_W;
  localparam SET_W = $clog2(SETS);
  localparam BANK_W = $clog2(BANKS);

  // issue: staging compare
  reg [STAGE-1:0] stage_hit;
  reg intake_hit;
  reg [STAGE-1:0] forward;


  always @* begin : b_compare
    integer slot;

    for (slot = 0; slot < STAGE; slot = slot + 1) begin
      stage_hit[slot] = stage_valid[slot] & (stage_sets[slot*SET_W+:SET_W] == s_set);
    end
    intake_hit = intake_valid & (intake_set == s_set);

    // the intake is younger than any staged copy of its set
    forward = intake_hit ? intake_slot : stage_hit;
  end

  // read: bank or staged line
  reg read_valid_reg;
  reg [BANK_W-1:0] read_bank_reg;
  reg [STAGE-1:0] read_forward_reg;
  reg [LINE_W-1:0] forward_line;
  reg [LINE_W-1:0] read_line;

  always @* begin : b_forward_line
    integer slot;

    forward_line = {LINE_W{1'b0}};
    for (slot = 0; slot < STAGE; slot = slot + 1) begin
      forward_line = forward_line | (stage_lines[slot*LINE_W+:LINE_W] & {LINE_W{read_forward_reg[slot]}});
    end
    read_line = |read_forward_reg ? forward_line : bank_lines[read_bank_reg*LINE_W+:LINE_W];
  end

  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= s_valid;
    end
    read_bank_reg <= s_set[BANK_W-1:0];
    read_forward_reg <= forward;
  end

  // decode
  reg decode_valid_reg;
  reg [LINE_W-1:0] decode_line_reg;

  always @(posedge clk) begin
    if (rst) begin
      decode_valid_reg <= 1'b0;
    end else begin
      decode_valid_reg <= read_valid_reg;
    end
    decode_line_reg <= read_line;
  end

  wire [WAYS*DATA_W-1:0] decoded_data;
  wire [WAYS-1:0] decoded_corrected;
  wire [WAYS-1:0] decoded_uncorrectable;

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      kmr_secded_dec #(
          .DATA_W(DATA_W)
      ) u_decode (
          .s_codeword(decode_line_reg[way*ENTRY_W+:ENTRY_W]),
          .m_data(decoded_data[way*DATA_W+:DATA_W]),
          .m_corrected(decoded_corrected[way]),
          .m_uncorrectable(decoded_uncorrectable[way])
      );
    end
  endgenerate

  // result
  reg result_valid_reg;
  reg [WAYS*DATA_W-1:0] result_data_reg;
  reg [WAYS-1:0] result_corrected_reg;
  reg [WAYS-1:0] result_uncorrectable_reg;

  always @(posedge clk) begin
    if (rst) begin
      result_valid_reg <= 1'b0;
      result_corrected_reg <= {WAYS{1'b0}};
      result_uncorrectable_reg <= {WAYS{1'b0}};
    end else begin
      result_valid_reg <= decode_valid_reg;
      result_corrected_reg <= decoded_corrected & {WAYS{decode_valid_reg}};
      result_uncorrectable_reg <= decoded_uncorrectable & {WAYS{decode_valid_reg}};
    end
    result_data_reg <= decoded_data;
  end

  assign m_valid = result_valid_reg;
  assign m_data = result_data_reg;
  assign m_corrected = result_corrected_reg;
  assign m_uncorrectable = result_uncorrectable_reg;

endmodule
