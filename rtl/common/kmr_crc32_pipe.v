module kmr_crc32_pipe #(
    parameter DATA_W = 480,
    parameter GROUPS = 4
) (
    input clk,

    input [DATA_W-1:0] s_data,
    output [31:0] m_crc
);

  localparam [31:0] POLYNOMIAL = 32'hedb88320;
  localparam GROUP_W = (DATA_W + GROUPS - 1) / GROUPS;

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

  function [DATA_W-1:0] group_window;
    input integer group_index;
    integer data_bit;
    begin
      group_window = {DATA_W{1'b0}};
      for (data_bit = 0; data_bit < DATA_W; data_bit = data_bit + 1) begin
        group_window[data_bit] = data_bit / GROUP_W == group_index;
      end
    end
  endfunction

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

  reg  [32*GROUPS-1:0] partial_reg;
  wire [32*GROUPS-1:0] partial_next;

  // stage one, each group's share of every crc bit
  genvar group;
  genvar crc_bit;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam [DATA_W-1:0] WINDOW = group_window(group);
      for (crc_bit = 0; crc_bit < 32; crc_bit = crc_bit + 1) begin : g_crc
        localparam [DATA_W-1:0] MASK = crc_mask(crc_bit) & WINDOW;
        assign partial_next[group*32+crc_bit] = ^(s_data & MASK);
      end
    end
  endgenerate

  always @(posedge clk) begin
    partial_reg <= partial_next;
  end

  // stage two
  generate
    for (crc_bit = 0; crc_bit < 32; crc_bit = crc_bit + 1) begin : g_sum
      wire [GROUPS-1:0] shares;
      for (group = 0; group < GROUPS; group = group + 1) begin : g_share
        assign shares[group] = partial_reg[group*32+crc_bit];
      end
      assign m_crc[crc_bit] = CONSTANT[crc_bit] ^ (^shares);
    end
  endgenerate

endmodule
