// included inside the body of a directory module that defines WAYS, WAY_W, DATA_W and IMAGE_W, so
// it has no include guard

function automatic [WAYS-1:0] lowest_way;
  input [WAYS-1:0] vector;
  integer shift;
  reg [WAYS-1:0] below;
  begin
    below = vector << 1;
    for (shift = 1; shift < WAYS; shift = shift * 2) begin
      below = below | (below << shift);
    end
    lowest_way = vector & ~below;
  end
endfunction

function automatic [WAY_W-1:0] encode_way;
  input [WAYS-1:0] one_hot;
  integer way_index;
  begin
    encode_way = {WAY_W{1'b0}};
    for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
      encode_way = encode_way | (way_index[WAY_W-1:0] & {WAY_W{one_hot[way_index]}});
    end
  end
endfunction

function automatic [DATA_W-1:0] select_entry;
  input [WAYS-1:0] one_hot;
  input [IMAGE_W-1:0] image;
  integer way_index;
  begin
    select_entry = {DATA_W{1'b0}};
    for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
      select_entry = select_entry
          | (image[way_index*DATA_W+:DATA_W] & {DATA_W{one_hot[way_index]}});
    end
  end
endfunction
