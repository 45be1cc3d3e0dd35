`include "kmr_defs.vh"

// Images of the snoop filter and directory arrays, rebuilt from the write ports of the arrays so that
// the inclusion check can compare them with the core models. Bound into the design by
// kmr_sys_array_bind.sv.

// socket number from the testbench path of an instance
function automatic int kmr_sys_path_index(string path, string key);
  int at = -1;
  int value = 0;
  for (int index = 0; index + key.len() <= path.len(); index++)
  if (at < 0 && path.substr(index, index + key.len() - 1) == key) at = index + key.len();
  if (at < 0) return -1;
  while (at < path.len() && path.getc(
      at
  ) >= "0" && path.getc(
      at
  ) <= "9") begin
    value = value * 10 + int'(path.getc(at) - "0");
    at++;
  end
  return value;
endfunction

// the number in the last "[n]" of a path, or -1
function automatic int kmr_sys_last_index(string path);
  int open = -1;
  int value = 0;
  for (int index = 0; index < path.len(); index++) if (path.getc(index) == "[") open = index;
  if (open < 0) return -1;
  for (int index = open + 1; index < path.len() && path.getc(index) != "]"; index++) begin
    if (path.getc(index) < "0" || path.getc(index) > "9") return -1;
    value = value * 10 + int'(path.getc(index) - "0");
  end
  return value;
endfunction

function automatic string kmr_sys_parent(string path);
  int dot = -1;
  for (int index = 0; index < path.len(); index++) if (path.getc(index) == ".") dot = index;
  return dot <= 0 ? "" : path.substr(0, dot - 1);
endfunction

// lookup pipeline of one slice, which names the slice of the set arrays below it
module kmr_sys_sf_slice
  import kmr_sys_pkg::*;
(
    input logic clk,
    input logic [`KMR_SLICE_W-1:0] slice_id
);
  // A static input raises no change event, so the slice is sampled on the clock instead.
  int recorded = -1;
  always @(posedge clk)
    if (!$isunknown(slice_id) && int'(slice_id) != recorded) begin
      recorded = int'(slice_id);
      sf_slice_paths[kmr_sys_parent($sformatf("%m"))] = recorded;
    end
endmodule

// one snoop filter array of one cluster and slice, written a whole set at a time
module kmr_sys_sf_image
  import kmr_sys_pkg::*;
#(
    parameter int WAYS   = `KMR_SF_WAYS,
    parameter int DATA_W = `KMR_SF_DATA_W,
    parameter int SETS   = `KMR_SF_SLICE_SETS
) (
    input logic clk,
    input logic rst,
    input logic s_write_valid,
    input logic s_write_ready,
    input logic [$clog2(SETS)-1:0] s_write_set,
    input logic [WAYS*DATA_W-1:0] s_write_data
);

  localparam bit SNOOP_FILTER = WAYS == `KMR_SF_WAYS && DATA_W == `KMR_SF_DATA_W;

  string path;
  int socket = -1;
  int slice = -1;
  int cluster = -1;

  bit resolved = 1'b0;
  int edges = 0;

  initial begin
    path = kmr_sys_parent($sformatf("%m"));
    if (SNOOP_FILTER) sf_array_paths.push_back(path);
  end

  // slice from the enclosing lookup, cluster from the generate index below it or else by name order
  function automatic void resolve();
    string lookup = "";
    string rest;
    int earlier = 0;
    socket = kmr_sys_path_index(path, "g_socket[");
    foreach (sf_slice_paths[prefix])
    if (prefix.len() < path.len() && path.substr(0, prefix.len() - 1) == prefix) begin
      lookup = prefix;
      slice  = sf_slice_paths[prefix];
    end
    if (lookup == "") begin
      sf_image_problem = {"no lookup pipeline encloses the set array ", path};
      return;
    end
    rest = path.substr(lookup.len(), path.len() - 1);
    cluster = kmr_sys_last_index(rest);
    if (cluster < 0) begin
      foreach (sf_array_paths[index]) begin
        string other = sf_array_paths[index];
        if (other.len() > lookup.len() && other.substr(
                0, lookup.len() - 1
            ) == lookup && other < path)
          earlier++;
      end
      cluster = earlier;
    end
    if (socket < 0 || socket >= SOCKETS_MAX || slice < 0 || slice >= `KMR_SLICES || cluster < 0 ||
        cluster >= CLUSTERS) begin
      sf_image_problem = $sformatf("set array %s resolves to socket %0d slice %0d cluster %0d",
                                   path, socket, slice, cluster);
      return;
    end
    if (sf_image_known[socket][slice][cluster])
      sf_image_problem = $sformatf(
          "two set arrays resolve to socket %0d slice %0d cluster %0d", socket, slice, cluster
      );
    sf_image_known[socket][slice][cluster] = 1'b1;
  endfunction

  // resolved once the lookup pipelines have published their slices
  always @(posedge clk) begin
    if (SNOOP_FILTER && !resolved && edges >= 2) begin
      resolved = 1'b1;
      resolve();
    end
    edges++;
    if (SNOOP_FILTER && socket >= 0 && slice >= 0 && cluster >= 0) begin
      if (rst) sf_image[socket][slice][cluster].delete();
      else if (s_write_valid && s_write_ready)
        sf_image[socket][slice][cluster][int'(s_write_set)] = s_write_data;
    end
  end

endmodule

// the directory of one slice, written one way at a time
module kmr_sys_dir_image
  import kmr_sys_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic [`KMR_SOCKET_W-1:0] socket_id,
    input logic [`KMR_SLICE_W-1:0] slice_id,
    input logic s_update_valid,
    input logic s_update_ready,
    input logic [`KMR_DIR_SET_W-1:0] s_update_set,
    input logic [`KMR_DIR_WAY_W-1:0] s_update_way,
    input logic [`KMR_DIR_DATA_W-1:0] s_update_entry,
    input logic m_result_valid,
    input logic [`KMR_DIR_SET_W-1:0] m_result_set,
    input logic m_result_bcast
);

  // The socket number is taken from the path, because socket_id is a static input that is only
  // meaningful out of reset.
  string path;
  int socket = -1;

  initial begin
    path   = kmr_sys_parent($sformatf("%m"));
    socket = kmr_sys_path_index(path, "g_socket[");
    if (socket < 0 || socket >= SOCKETS_MAX)
      dir_image_problem = {"cannot tell the socket of directory ", path};
  end

  always @(posedge clk) begin
    if (socket >= 0 && socket < SOCKETS_MAX) begin
      dir_image_known[socket][int'(slice_id)] = 1'b1;
      if (rst) begin
        dir_image[socket][int'(slice_id)].delete();
        dir_broadcast[socket][int'(slice_id)].delete();
      end else begin
        if (s_update_valid && s_update_ready)
          dir_image[socket][int'(slice_id)][int'({s_update_set, s_update_way})] = s_update_entry;
        if (m_result_valid && m_result_bcast)
          dir_broadcast[socket][int'(slice_id)][int'(m_result_set)] = 1'b1;
      end
    end
  end

endmodule
