module kmr_crc32 #(
    parameter DATA_W = 480
) (
    input [DATA_W-1:0] s_data,
    output [31:0] m_crc
);

  localparam [31:0] POLYNOMIAL = 32'hedb88320;

  // one bit step of the reflected register with a zero input bit
  function [31:0] step;
    input [31:0] state;
    begin
      step = state[0] ? (state >> 1) ^ POLYNOMIAL : state >> 1;
    end
  endfunction

  // input bit i is fed at step i, byte 0 first and each byte lsb first
  function [DATA_W-1:0] crc_mask;
    input integer crc_index;
    integer data_bit;
    reg [31:0] impulse;
    begin
      crc_mask = {DATA_W{1'b0}};
      impulse  = POLYNOMIAL;
      for (data_bit = DATA_W - 1; data_bit >= 0; data_bit = data_bit - 1) begin
        crc_mask[data_bit] = ((impulse >> crc_index) & 1) != 0;
        impulse = step(impulse);
      end
    end
  endfunction

  // initial value run through the message, then the final inversion
  function [31:0] crc_constant;
    input integer data_w;
    integer data_bit;
    reg [31:0] state;
    begin
      state = 32'hffffffff;
      for (data_bit = 0; data_bit < data_w; data_bit = data_bit + 1) begin
        state = step(state);
      end
      crc_constant = ~state;
    end
  endfunction

  localparam [31:0] CONSTANT = crc_constant(DATA_W);

  genvar crc_bit;
  generate
    for (crc_bit = 0; crc_bit < 32; crc_bit = crc_bit + 1) begin : g_crc
      localparam [DATA_W-1:0] MASK = crc_mask(crc_bit);
      assign m_crc[crc_bit] = CONSTANT[crc_bit] ^ (^(s_data & MASK));
    end
  endgenerate

endmodule
