// included inside the body of a module that defines TAG_W, SET_W and LINE_W for the directory, so
// it has no include guard

// the line of an entry follows from its tag, its set and the fixed slice and home
function automatic [LINE_W-1:0] entry_line;
  input [TAG_W-1:0] tag;
  input [SET_W-1:0] set;
  input [`KMR_SOCKET_W-1:0] socket;
  input [`KMR_SLICE_W-1:0] slice;
  reg [LINE_W-1:0] upper;
  begin
    upper = {socket, tag, set ^ tag[SET_W-1:0] ^ tag[2*SET_W-1:SET_W], 2'b00};
    entry_line = {upper[LINE_W-1:2], slice ^ `KMR_SLICE_OF(upper)};
  end
endfunction
