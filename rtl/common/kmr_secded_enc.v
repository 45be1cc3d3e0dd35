module kmr_secded_enc #(
    parameter DATA_W = 37
) (
    input [DATA_W-1:0] s_data,
    output [DATA_W+check_width(DATA_W)-1:0] m_codeword
);

  localparam CHECK_W = check_width(DATA_W);
  localparam HAMMING_W = CHECK_W - 1;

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

  // data bit j sits at the j-th hamming position that is not a power of two, counting from 3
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

  function integer weight;
    input integer value;
    integer shift;
    begin
      weight = 0;
      for (shift = 0; shift < 31; shift = shift + 1) begin
        weight = weight + ((value >> shift) & 1);
      end
    end
  endfunction

  // overall parity takes the data bits whose column has even weight
  function [DATA_W-1:0] check_mask;
    input integer check_index;
    integer data_index;
    begin
      check_mask = {DATA_W{1'b0}};
      for (data_index = 0; data_index < DATA_W; data_index = data_index + 1) begin
        if (check_index < HAMMING_W) begin
          check_mask[data_index] = ((column(data_index) >> check_index) & 1) != 0;
        end else begin
          check_mask[data_index] = (weight(column(data_index)) & 1) == 0;
        end
      end
    end
  endfunction

  wire [CHECK_W-1:0] check;

  genvar check_bit;
  generate
    for (check_bit = 0; check_bit < CHECK_W; check_bit = check_bit + 1) begin : g_check
      localparam [DATA_W-1:0] MASK = check_mask(check_bit);
      assign check[check_bit] = ^(s_data & MASK);
    end
  endgenerate

  // codeword is {check, data}, with hamming parity 2^k in check bit k and overall parity on top
  assign m_codeword = {check, s_data};

endmodule
