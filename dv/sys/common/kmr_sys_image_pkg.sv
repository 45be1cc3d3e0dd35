`include "kmr_defs.vh"

package kmr_sys_image_pkg;

  localparam int SF_SET_W = `KMR_SF_WAYS * `KMR_SF_DATA_W;

  typedef bit [SF_SET_W-1:0] sf_set_image_t;
  typedef bit [`KMR_DIR_DATA_W-1:0] dir_entry_t;

  import "DPI-C" function string kmr_sys_image_problem();
  import "DPI-C" function int kmr_sys_image_instance();
  import "DPI-C" function int kmr_sys_image_sizes(
    input int sf_sets,
    input int sf_bits,
    input int dir_sets,
    input int dir_ways,
    input int dir_bits
  );
  import "DPI-C" function void kmr_sys_image_sf_register(
    input int socket,
    input int slice,
    input int owner
  );
  import "DPI-C" function void kmr_sys_image_dir_register(
    input int socket,
    input int slice,
    input int owner
  );
  import "DPI-C" function int kmr_sys_image_sf_known(
    input int socket,
    input int slice
  );
  import "DPI-C" function int kmr_sys_image_dir_known(
    input int socket,
    input int slice
  );
  import "DPI-C" function void kmr_sys_image_sf_clear(
    input int socket,
    input int slice,
    input int cluster
  );
  import "DPI-C" function void kmr_sys_image_sf_write(
    input int socket,
    input int slice,
    input int cluster,
    input int set,
    input sf_set_image_t data
  );
  import "DPI-C" function int kmr_sys_image_sf_read(
    input int socket,
    input int slice,
    input int cluster,
    input int set,
    output sf_set_image_t data
  );
  import "DPI-C" function void kmr_sys_image_dir_clear(
    input int socket,
    input int slice
  );
  import "DPI-C" function void kmr_sys_image_dir_write(
    input int socket,
    input int slice,
    input int key,
    input dir_entry_t entry
  );
  import "DPI-C" function void kmr_sys_image_dir_broadcast(
    input int socket,
    input int slice,
    input int set
  );
  import "DPI-C" function int kmr_sys_image_dir_read(
    input int socket,
    input int slice,
    input int key,
    output dir_entry_t entry
  );
  import "DPI-C" function int kmr_sys_image_dir_is_broadcast(
    input int socket,
    input int slice,
    input int set
  );

endpackage
