`include "kmr_defs.vh"

// Images of the snoop filter and directory arrays, rebuilt from the write ports of the arrays so that
// the inclusion check can compare them with the core models. Bound into the design by
// kmr_sys_array_bind.sv. The images are kept in C (kmr_sys_image.c), because the engines are
// verilated as a separate model and a package variable would exist once in each model.

// socket number from the testbench path of an instance, or -1
function automatic int kmr_sys_path_socket(string path);
  string key = "g_socket[";
  int value = 0;
  int at = -1;
  for (int index = 0; index + key.len() <= path.len(); index++)
  if (at < 0 && path.substr(index, index + key.len() - 1) == key) at = index + key.len();
  if (at < 0 || at >= path.len() || path.getc(at) < "0" || path.getc(at) > "9") return -1;
  while (at < path.len() && path.getc(at) >= "0" && path.getc(at) <= "9") begin
    value = value * 10 + int'(path.getc(at) - "0");
    at++;
  end
  return value;
endfunction

// the four snoop filter arrays of one slice, written a whole set at a time
module kmr_sys_sf_image
  import kmr_sys_image_pkg::*;
#(
    parameter int CLUSTERS = `KMR_CLUSTERS,
    parameter int SET_W    = `KMR_SF_SET_W
) (
    input logic clk,
    input logic rst,
    input logic [`KMR_SLICE_W-1:0] slice_id,
    input logic [CLUSTERS-1:0] s_write_valid,
    input logic [CLUSTERS-1:0] s_write_ready,
    input logic [CLUSTERS*SET_W-1:0] s_write_set,
    input logic [CLUSTERS*SF_SET_W-1:0] s_write_data
);

  // The lookup pipeline has no socket number, so it is taken from the path, which a verilated
  // engine model also reports in full.
  int owner;
  int socket = -1;
  int slice = -1;

  initial begin
    owner  = kmr_sys_image_instance();
    socket = kmr_sys_path_socket($sformatf("%m"));
  end

  // slice_id is a static input, so it is sampled on the clock and registered once
  always @(posedge clk) begin
    if (!$isunknown(slice_id) && int'(slice_id) != slice) begin
      slice = int'(slice_id);
      kmr_sys_image_sf_register(socket, slice, owner);
    end
    if (socket >= 0 && slice >= 0) begin
      for (int cluster = 0; cluster < CLUSTERS; cluster++) begin
        if (rst) kmr_sys_image_sf_clear(socket, slice, cluster);
        else if (s_write_valid[cluster] && s_write_ready[cluster])
          kmr_sys_image_sf_write(socket, slice, cluster, int'(s_write_set[cluster*SET_W+:SET_W]),
                                 s_write_data[cluster*SF_SET_W+:SF_SET_W]);
      end
    end
  end

endmodule

// the directory of one slice, written one way at a time
module kmr_sys_dir_image
  import kmr_sys_image_pkg::*;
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

  int owner;
  int socket = -1;
  int slice = -1;

  initial owner = kmr_sys_image_instance();

  always @(posedge clk) begin
    if (!$isunknown({socket_id, slice_id}) && (int'(socket_id) != socket || int'(slice_id) != slice))
    begin
      socket = int'(socket_id);
      slice  = int'(slice_id);
      kmr_sys_image_dir_register(socket, slice, owner);
    end
    if (socket >= 0) begin
      if (rst) kmr_sys_image_dir_clear(socket, slice);
      else begin
        if (s_update_valid && s_update_ready)
          kmr_sys_image_dir_write(socket, slice, int'({s_update_set, s_update_way}), s_update_entry);
        if (m_result_valid && m_result_bcast)
          kmr_sys_image_dir_broadcast(socket, slice, int'(m_result_set));
      end
    end
  end

endmodule
