module kmr_crc32_pipe_chk #(
    parameter int DATA_W = 480
) (
    input logic clk,
    input logic [DATA_W-1:0] s_data,
    input logic [31:0] m_crc
);

  // zlib crc32, a byte at a time from byte 0 and bit by bit for a partial last byte
  logic [31:0] crc_table[256];

  initial begin
    logic [31:0] entry;
    for (int value = 0; value < 256; value++) begin
      entry = 32'(value);
      for (int step = 0; step < 8; step++)
      entry = entry[0] ? (entry >> 1) ^ 32'hedb88320 : entry >> 1;
      crc_table[value] = entry;
    end
  end

  function automatic logic [31:0] crc32(input logic [DATA_W-1:0] data);
    logic [31:0] state = 32'hffffffff;
    logic feedback;
    for (int byte_index = 0; byte_index < DATA_W / 8; byte_index++)
    state = (state >> 8) ^ crc_table[state[7:0]^data[8*byte_index+:8]];
    for (int index = DATA_W / 8 * 8; index < DATA_W; index++) begin
      feedback = state[0] ^ data[index];
      state = state >> 1;
      if (feedback) state ^= 32'hedb88320;
    end
    return ~state;
  endfunction

  // The unit has no reset, so the check starts once one edge has filled the pipeline.
  logic primed = 1'b0;
  logic [31:0] expected;

  always_ff @(posedge clk) begin
    primed   <= 1'b1;
    expected <= crc32(s_data);
  end

  a_crc_one_cycle_later :
  assert property (@(posedge clk) primed |-> m_crc == expected);

  c_zero_data :
  cover property (@(posedge clk) primed && s_data == '0);

endmodule

bind kmr_crc32_pipe kmr_crc32_pipe_chk #(
    .DATA_W(DATA_W)
) u_kmr_crc32_pipe_chk (
    .clk(clk),
    .s_data(s_data),
    .m_crc(m_crc)
);
