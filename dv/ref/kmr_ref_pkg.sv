package kmr_ref_pkg;

  // return codes
  localparam int KMR_REF_OK = 0;
  localparam int KMR_REF_ERR_SWMR = 1;
  localparam int KMR_REF_ERR_STALE_LOAD = 2;
  localparam int KMR_REF_ERR_STALE_FILL = 3;
  localparam int KMR_REF_ERR_CORRUPT = 4;
  localparam int KMR_REF_ERR_STATE = 5;
  localparam int KMR_REF_ERR_LOST = 6;
  localparam int KMR_REF_ERR_MEMORY = 7;
  localparam int KMR_REF_ERR_ARGUMENT = 8;
  localparam int KMR_REF_ERR_POISON = 9;

  // counters
  localparam int KMR_REF_CNT_MESSAGES = 0;
  localparam int KMR_REF_CNT_LOADS = 1;
  localparam int KMR_REF_CNT_LOADS_POISONED = 2;
  localparam int KMR_REF_CNT_STORES = 3;
  localparam int KMR_REF_CNT_FILLS = 4;
  localparam int KMR_REF_CNT_FILLS_POISONED = 5;
  localparam int KMR_REF_CNT_GRANTS = 6;
  localparam int KMR_REF_CNT_SNOOPS = 7;
  localparam int KMR_REF_CNT_EVICTS = 8;
  localparam int KMR_REF_CNT_WRITEBACKS = 9;
  localparam int KMR_REF_CNT_WRITEBACKS_CANCELLED = 10;
  localparam int KMR_REF_CNT_MEM_WRITES = 11;
  localparam int KMR_REF_CNT_MEM_READS = 12;
  localparam int KMR_REF_CNT_MEM_READS_STALE = 13;
  localparam int KMR_REF_CNT_ERRORS = 14;
  localparam int KMR_REF_CNT_LINES = 15;
  localparam int KMR_REF_CNT_LINES_LOST = 16;
  localparam int KMR_REF_CNT_EVICT_SNOOPS = 17;
  localparam int KMR_REF_CNT_EVICT_SNOOPS_DATA = 18;

  // options
  localparam int KMR_REF_OPT_STRICT_MEM_READ = 0;
  localparam int KMR_REF_OPT_ALLOW_POISON = 1;

  // model control
  import "DPI-C" function int kmr_ref_init();
  import "DPI-C" function int kmr_ref_set_option(
    input int option,
    input int value
  );
  import "DPI-C" function void kmr_ref_line_data(
    input longint line,
    input longint version,
    output bit [511:0] data
  );
  import "DPI-C" function int kmr_ref_version_of(
    input longint line,
    input bit [511:0] data,
    output longint version
  );
  import "DPI-C" function int kmr_ref_initial_data(
    input longint line,
    output bit [511:0] data
  );

  // core events
  import "DPI-C" function int kmr_ref_load(
    input int socket,
    input int cluster,
    input int core,
    input longint line,
    input bit [511:0] data,
    input int poison
  );
  import "DPI-C" function int kmr_ref_store(
    input int socket,
    input int cluster,
    input int core,
    input longint line,
    output bit [511:0] data
  );
  import "DPI-C" function int kmr_ref_fill(
    input int socket,
    input int cluster,
    input int core,
    input longint line,
    input int state,
    input bit [511:0] data,
    input int poison,
    input int error
  );
  import "DPI-C" function int kmr_ref_grant(
    input int socket,
    input int cluster,
    input int core,
    input longint line,
    input int state
  );
  import "DPI-C" function int kmr_ref_snoop(
    input int socket,
    input int cluster,
    input int core,
    input longint line,
    input int op,
    input int new_state,
    input int has_data,
    input bit [511:0] data,
    input int poison
  );
  import "DPI-C" function int kmr_ref_request(
    input int socket,
    input int cluster,
    input int core,
    input longint line
  );
  import "DPI-C" function int kmr_ref_evict(
    input int socket,
    input int cluster,
    input int core,
    input longint line
  );
  import "DPI-C" function int kmr_ref_evict_done(
    input int socket,
    input int cluster,
    input int core,
    input longint line
  );
  import "DPI-C" function int kmr_ref_writeback(
    input int socket,
    input int cluster,
    input int core,
    input longint line,
    input bit [511:0] data,
    input int poison,
    input int cancelled
  );
  import "DPI-C" function int kmr_ref_exclude(
    input int socket,
    input int cluster,
    input int core
  );
  import "DPI-C" function int kmr_ref_poison(
    input int socket,
    input int cluster,
    input int core,
    input longint line
  );
  import "DPI-C" function int kmr_ref_excluded_fill(
    input int socket,
    input int cluster,
    input int core,
    input longint line,
    input int state
  );

  // faults that lose data
  import "DPI-C" function int kmr_ref_lose_link(
    input int socket_a,
    input int socket_b
  );
  import "DPI-C" function int kmr_ref_reset_socket(input int socket);

  // memory events
  import "DPI-C" function int kmr_ref_mem_write(
    input int socket,
    input longint line,
    input bit [511:0] data,
    input int poison
  );
  import "DPI-C" function int kmr_ref_mem_read(
    input int socket,
    input longint line,
    input bit [511:0] data,
    input int poison
  );

  // end of test
  import "DPI-C" function int kmr_ref_final();
  import "DPI-C" function string kmr_ref_message();
  import "DPI-C" function longint kmr_ref_counter(input int which);
  import "DPI-C" function string kmr_ref_summary();
  import "DPI-C" function int kmr_ref_core_state(
    input int socket,
    input int cluster,
    input int core,
    input longint line
  );
  import "DPI-C" function longint kmr_ref_latest(input longint line);

endpackage
