module kmr_secded_dec #(
    parameter DATA_W = 37
) (
    input [DATA_W+check_width(DATA_W)-1:0] s_codeword,
    output [DATA_W-1:0] m_data,
    output m_corrected,
    output m_uncorrectable
);

  localparam CHECK_W = check_width(DATA_W);
  localparam HAMMING_W = CHECK_W - 1;
  localparam LAST_COLUMN = column(DATA_W - 1);

  function integer check_width;
    input integer data_w;
    integer hamming_w;
    begin
      hamming_w = 1;
      while ((1 << hamming_w) < data_w + hamming_w + 1) begin
        hamming_w = hamming_w + 1;
      end
      check_width = hamming_w + 1;
    end
  endfunction

  function integer column;
    input integer data_index;
    integer position;
    integer found;
    begin
      position = 2;
      found = -1;
      while (found < data_index) begin
        position = position + 1;
        if ((position & (position - 1)) != 0) begin
          found = found + 1;
        end
      end
      column = position;
    end
  endfunction

  function [HAMMING_W-1:0] column_code;
    input integer data_index;
    integer code_index;
    begin
      column_code = {HAMMING_W{1'b0}};
      for (code_index = 0; code_index < HAMMING_W; code_index = code_index + 1) begin
        column_code[code_index] = ((column(data_index) >> code_index) & 1) != 0;
      end
    end
  endfunction

  function [DATA_W-1:0] syndrome_mask;
    input integer syndrome_index;
    integer data_index;
    begin
      syndrome_mask = {DATA_W{1'b0}};
      for (data_index = 0; data_index < DATA_W; data_index = data_index + 1) begin
        syndrome_mask[data_index] = ((column(data_index) >> syndrome_index) & 1) != 0;
      end
    end
  endfunction

  wire [DATA_W-1:0] data;
  wire [HAMMING_W-1:0] syndrome;
  wire [HAMMING_W-1:0] syndrome_one_hot;
  wire [DATA_W-1:0] flip;
  wire parity_error;
  wire syndrome_zero;
  wire syndrome_check;
  wire syndrome_data;
  wire located;

  // codeword is {check, data}, with hamming parity 2^k in check bit k and overall parity on top
  assign data = s_codeword[DATA_W-1:0];

  // syndrome
  genvar syndrome_bit;
  generate
    for (
        syndrome_bit = 0; syndrome_bit < HAMMING_W; syndrome_bit = syndrome_bit + 1
    ) begin : g_syndrome
      localparam [DATA_W-1:0] MASK = syndrome_mask(syndrome_bit);
      localparam [HAMMING_W-1:0] ONE_HOT = 1 << syndrome_bit;
      assign syndrome[syndrome_bit] = s_codeword[DATA_W+syndrome_bit] ^ (^(data & MASK));
      assign syndrome_one_hot[syndrome_bit] = syndrome == ONE_HOT;
    end
  endgenerate

  assign parity_error = ^s_codeword;

  // correction
  genvar data_bit;
  generate
    for (data_bit = 0; data_bit < DATA_W; data_bit = data_bit + 1) begin : g_correct
      localparam [HAMMING_W-1:0] COLUMN = column_code(data_bit);
      assign flip[data_bit] = parity_error & (syndrome == COLUMN);
    end
  endgenerate

  assign m_data = data ^ flip;

  // classification
  assign syndrome_zero = ~|syndrome;
  assign syndrome_check = |syndrome_one_hot;

  generate
    if (LAST_COLUMN == (1 << HAMMING_W) - 1) begin : g_all_columns
      assign syndrome_data = ~syndrome_zero & ~syndrome_check;
    end else begin : g_some_columns
      localparam [HAMMING_W-1:0] LAST_CODE = column_code(DATA_W - 1);
      assign syndrome_data = ~syndrome_zero & ~syndrome_check & (syndrome <= LAST_CODE);
    end
  endgenerate

  assign located = syndrome_zero | syndrome_check | syndrome_data;

  // an odd error count whose syndrome points past the last column is more than one bit
  assign m_corrected = parity_error & located;
  assign m_uncorrectable = parity_error ? ~located : ~syndrome_zero;

endmodule
