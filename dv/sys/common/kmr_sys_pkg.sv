`include "kmr_defs.vh"

package kmr_sys_pkg;

  localparam int SOCKETS_MAX = `KMR_SOCKETS;
  localparam int CLUSTERS = `KMR_CLUSTERS;
  localparam int CORES = `KMR_CORES;
  localparam int LINKS = `KMR_LINKS;
  localparam int PORTS = `KMR_AXI_PORTS;
  localparam int PAIRS_MAX = 6;
  localparam int LINE_W = `KMR_LINE_W;
  localparam int CLASSES = `KMR_ERR_CLASSES;

  typedef bit [LINE_W-1:0] line_t;

  // register map
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_PARAM = 12'h004;
  localparam bit [11:0] REG_STATUS = 12'h008;
  localparam bit [11:0] REG_TO_CORE = 12'h010;
  localparam bit [11:0] REG_TO_SNOOP = 12'h014;
  localparam bit [11:0] REG_TO_REQ = 12'h018;
  localparam bit [11:0] REG_LINK_TIMEOUT = 12'h01C;
  localparam bit [11:0] REG_SCRUB = 12'h020;
  localparam bit [11:0] REG_HOLD = 12'h024;
  localparam bit [11:0] REG_LINK_ENABLE = 12'h028;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h030;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h034;
  localparam bit [11:0] REG_CONTAIN_CORE = 12'h040;
  localparam bit [11:0] REG_CONTAIN_LINK = 12'h044;
  localparam bit [11:0] REG_INJECT = 12'h050;
  localparam bit [11:0] REG_PERF_CTRL = 12'h060;
  localparam bit [11:0] REG_PERF_CYCLES = 12'h064;

  localparam bit [31:0] ID_VALUE = 32'h4B4D_0100;
  localparam bit [31:0] PARAM_VALUE = 32'h0008_4430;

  function automatic bit [11:0] reg_perf_lookup(int port);
    return 12'h070 + 12'(4 * port);
  endfunction

  function automatic bit [11:0] reg_log_status(int class_index);
    return 12'h100 + 12'(16 * class_index);
  endfunction

  function automatic bit [11:0] reg_log_addr_lo(int class_index);
    return 12'h104 + 12'(16 * class_index);
  endfunction

  function automatic bit [11:0] reg_log_addr_hi(int class_index);
    return 12'h108 + 12'(16 * class_index);
  endfunction

  function automatic bit [11:0] reg_log_info(int class_index);
    return 12'h10C + 12'(16 * class_index);
  endfunction

  // STATUS fields
  localparam int STATUS_SWEEP_DONE = 0;
  localparam int STATUS_HOME_OPEN = 1;
  localparam int STATUS_LINK_UP = 4;
  localparam int STATUS_LINK_DOWN = 8;
  localparam int STATUS_CLEANUP_DONE = 16;

  // CONTAIN_LINK fields
  localparam int CONTAIN_CONTAINED = 0;
  localparam int CONTAIN_BY_TIMEOUT = 4;
  localparam int CONTAIN_BY_INIT = 8;
  localparam int CONTAIN_BY_SOFTWARE = 12;

  // LOG_STATUS and LOG_INFO fields
  localparam int LOG_VALID = 0;
  localparam int LOG_OVERFLOW = 1;
  localparam int LOG_COUNT_LO = 16;
  localparam int INFO_SLICE_LO = 0;
  localparam int INFO_CLUSTER_LO = 2;
  localparam int INFO_CORE_LO = 4;
  localparam int INFO_LINK_LO = 7;
  localparam int INFO_DETAIL_LO = 26;

  // INJECT fields
  localparam int INJECT_ARM = 0;
  localparam int INJECT_TARGET = 1;
  localparam int INJECT_DOUBLE = 2;
  localparam int INJECT_SLICE_LO = 4;
  localparam int INJECT_CLUSTER_LO = 6;
  localparam int INJECT_BIT_LO = 8;

  // error classes as integers
  localparam int ERR_SF_CE = int'(`KMR_ERR_SF_CE);
  localparam int ERR_SF_UE = int'(`KMR_ERR_SF_UE);
  localparam int ERR_DIR_CE = int'(`KMR_ERR_DIR_CE);
  localparam int ERR_DIR_UE = int'(`KMR_ERR_DIR_UE);
  localparam int ERR_LINK_REPLAY = int'(`KMR_ERR_LINK_REPLAY);
  localparam int ERR_LINK_RETRAIN = int'(`KMR_ERR_LINK_RETRAIN);
  localparam int ERR_LINK_DOWN = int'(`KMR_ERR_LINK_DOWN);
  localparam int ERR_PROTOCOL = int'(`KMR_ERR_PROTOCOL);
  localparam int ERR_TIMEOUT = int'(`KMR_ERR_TIMEOUT);
  localparam int ERR_MEM = int'(`KMR_ERR_MEM);
  localparam int ERR_POISON = int'(`KMR_ERR_POISON);
  localparam int ERR_CONTAIN = int'(`KMR_ERR_CONTAIN);

  function automatic string class_name(int class_index);
    case (class_index)
      ERR_SF_CE: return "SF_CE";
      ERR_SF_UE: return "SF_UE";
      ERR_DIR_CE: return "DIR_CE";
      ERR_DIR_UE: return "DIR_UE";
      ERR_LINK_REPLAY: return "LINK_REPLAY";
      ERR_LINK_RETRAIN: return "LINK_RETRAIN";
      ERR_LINK_DOWN: return "LINK_DOWN";
      ERR_PROTOCOL: return "PROTOCOL";
      ERR_TIMEOUT: return "TIMEOUT";
      ERR_MEM: return "MEM";
      ERR_POISON: return "POISON";
      default: return "CONTAIN";
    endcase
  endfunction

  // core states and opcodes as integers
  localparam int CORE_I = int'(`KMR_CORE_I);
  localparam int CORE_S = int'(`KMR_CORE_S);
  localparam int CORE_E = int'(`KMR_CORE_E);
  localparam int CORE_M = int'(`KMR_CORE_M);

  localparam int OP_READ_SHARED = int'(`KMR_OP_READ_SHARED);
  localparam int OP_READ_UNIQUE = int'(`KMR_OP_READ_UNIQUE);
  localparam int OP_WRITE_BACK = int'(`KMR_OP_WRITE_BACK);
  localparam int OP_EVICT = int'(`KMR_OP_EVICT);
  localparam int OP_SNP_FWD_SHARED = int'(`KMR_OP_SNP_FWD_SHARED);
  localparam int OP_SNP_FWD_UNIQUE = int'(`KMR_OP_SNP_FWD_UNIQUE);
  localparam int OP_SNP_SHARED = int'(`KMR_OP_SNP_SHARED);
  localparam int OP_SNP_UNIQUE = int'(`KMR_OP_SNP_UNIQUE);
  localparam int OP_SNP_INV = int'(`KMR_OP_SNP_INV);
  localparam int OP_SNP_RESP = int'(`KMR_OP_SNP_RESP);
  localparam int OP_SNP_RESP_DATA = int'(`KMR_OP_SNP_RESP_DATA);
  localparam int OP_SNP_RESP_FWDED = int'(`KMR_OP_SNP_RESP_FWDED);
  localparam int OP_COMP_ACK = int'(`KMR_OP_COMP_ACK);
  localparam int OP_WB_DATA = int'(`KMR_OP_WB_DATA);
  localparam int OP_COMP = int'(`KMR_OP_COMP);
  localparam int OP_WB_GO = int'(`KMR_OP_WB_GO);

  localparam int LOP_RD_SHARED = int'(`KMR_LOP_RD_SHARED);
  localparam int LOP_RD_UNIQUE = int'(`KMR_LOP_RD_UNIQUE);
  localparam int LOP_WRITE_BACK = int'(`KMR_LOP_WRITE_BACK);
  localparam int LOP_EVICT = int'(`KMR_LOP_EVICT);
  localparam int LOP_SNP_SHARED = int'(`KMR_LOP_SNP_SHARED);
  localparam int LOP_SNP_UNIQUE = int'(`KMR_LOP_SNP_UNIQUE);
  localparam int LOP_SNP_INV = int'(`KMR_LOP_SNP_INV);
  localparam int LOP_COMP = int'(`KMR_LOP_COMP);
  localparam int LOP_WB_GO = int'(`KMR_LOP_WB_GO);
  localparam int LOP_COMP_ACK = int'(`KMR_LOP_COMP_ACK);
  localparam int LOP_SNP_RESP = int'(`KMR_LOP_SNP_RESP);
  localparam int LOP_DATA = int'(`KMR_LOP_DATA);
  localparam int LOP_SNP_RESP_DATA = int'(`KMR_LOP_SNP_RESP_DATA);
  localparam int LOP_WB_DATA = int'(`KMR_LOP_WB_DATA);

  localparam int LST_I = int'(`KMR_LST_I);
  localparam int LST_S = int'(`KMR_LST_S);
  localparam int LST_O = int'(`KMR_LST_O);

  // cluster port channels in the port log
  localparam int CH_REQ = 0;
  localparam int CH_SNP = 1;
  localparam int CH_RSPU = 2;
  localparam int CH_DATU = 3;
  localparam int CH_RSPD = 4;
  localparam int CH_DATD = 5;

  // commands to the cluster models
  typedef enum int {
    CMD_LOAD,
    CMD_STORE,
    CMD_EVICT,
    CMD_STALL,
    CMD_POOL,
    CMD_RANDOM,
    CMD_KNOB,
    CMD_CASE,
    CMD_REPORT
  } command_e;

  typedef enum int {
    KNOB_ISSUE_PERCENT,
    KNOB_LOAD_PERCENT,
    KNOB_STORE_PERCENT,
    KNOB_CAPACITY,
    KNOB_PER_CORE_LIMIT,
    KNOB_LATENCY_LIMIT,
    KNOB_SNP_CREDITS,
    KNOB_RSP_CREDITS,
    KNOB_DAT_CREDITS,
    KNOB_CREDIT_SKIP,
    KNOB_SNOOP_DELAY_MIN,
    KNOB_SNOOP_DELAY_MAX,
    KNOB_FORWARD_DELAY,
    KNOB_SNOOP_CREDIT_HOLD,
    KNOB_ALLOW_ERRORS,
    KNOB_VERBOSE,
    KNOB_DAT_SHUFFLE,
    KNOB_FORWARD_JITTER,
    KNOB_ACK_JITTER
  } knob_e;

  typedef struct {
    command_e kind;
    int core;
    line_t line;
    knob_e knob;
    int value;
  } command_t;

  // one core operation of a directed crossing
  typedef struct {
    int s;
    int c;
    int k;
    command_e kind;
  } race_op_t;

  command_t cluster_commands[SOCKETS_MAX][CLUSTERS][$];
  line_t cluster_pool[SOCKETS_MAX][CLUSTERS][$];

  // commands to the memory models
  typedef enum int {
    MEM_READ_LATENCY,
    MEM_READ_JITTER,
    MEM_WRITE_LATENCY,
    MEM_WRITE_JITTER,
    MEM_READY_PERCENT,
    MEM_INTERLEAVE,
    MEM_REORDER,
    MEM_STALE_READS,
    MEM_CHECK_READ_AFTER_WRITE,
    MEM_ALLOW_ERRORS,
    MEM_REPORT
  } memory_knob_e;

  typedef struct {
    memory_knob_e knob;
    int value;
  } memory_command_t;

  memory_command_t memory_commands[SOCKETS_MAX][PORTS][$];

  // register accesses, served by the APB driver of the socket
  class apb_request;
    bit write;
    bit [`KMR_APB_ADDR_W-1:0] address;
    bit [`KMR_APB_DATA_W-1:0] data;
    bit [`KMR_APB_DATA_W-1:0] read_data;
    bit error;
    bit done;

    function new(bit write, bit [`KMR_APB_ADDR_W-1:0] address, bit [`KMR_APB_DATA_W-1:0] data);
      this.write = write;
      this.address = address;
      this.data = data;
      this.read_data = '0;
      this.error = 1'b0;
      this.done = 1'b0;
    endfunction
  endclass

  apb_request apb_queue[SOCKETS_MAX][$];

  // model state published every cycle by the socket wrappers
  typedef struct {
    bit idle;
    bit excluded_any;
    int outstanding;
    int req_credits;
    int rsp_credits;
    int dat_credits;
    longint completions;
    longint latency_max;
    longint fills;
    longint grants;
    longint error_completions;
    longint poisoned_fills;
    longint requests;
    longint loads;
    longint stores;
    longint evicts;
    longint forwards;
    longint snoops_from_invalid;
  } cluster_status_t;

  typedef struct {
    bit idle;
    longint reads;
    longint writes;
    longint stale_served;
    longint poisoned_writes;
  } memory_status_t;

  typedef struct {
    bit irq;
    bit in_reset;
    longint requests[CLUSTERS];
    longint first_credit[CLUSTERS];
    longint first_request[CLUSTERS];
  } socket_status_t;

  cluster_status_t cluster_status[SOCKETS_MAX][CLUSTERS];
  memory_status_t memory_status[SOCKETS_MAX][PORTS];
  socket_status_t socket_status[SOCKETS_MAX];

  // port and link logs, filled only while logging is on
  bit log_enable = 1'b0;

  typedef struct {
    longint cycle;
    int socket;
    int cluster;
    int channel;
    int op;
    int core;
    int id;
    int req_core;
    line_t line;
    int state;
    bit error;
    bit poison;
    bit beat;
  } port_event_t;

  port_event_t port_log[$];

  typedef struct {
    longint cycle;
    int from_socket;
    int to_socket;
    int op;
    line_t line;
    int tag;
    int src_tag;
    int state;
    bit error;
    bit hit;
    bit data;
    bit beat;
    bit cancel;
    bit poison;
  } link_event_t;

  link_event_t link_log[$];

  // idle intra-cluster forwards, from the REQ wire to the SNP wire
  typedef struct {
    int socket;
    int cluster;
    int op;
    line_t line;
    longint request_cycle;
    longint snoop_cycle;
  } forward_sample_t;

  forward_sample_t forward_samples[$];

  // link monitors, per pair and direction (0 is from end a to end b)
  typedef struct {
    longint carried;
    longint new_flits;
    longint replayed;
    longint accepted;
    longint bad_crc;
    longint out_of_sequence;
    longint messages;
    longint data_beats;
    longint initializations;
  } link_stats_t;

  link_stats_t link_stats[PAIRS_MAX][2];
  bit link_lost[PAIRS_MAX];

  // array images for the inclusion check, kept in C by the images bound to the arrays
  typedef kmr_sys_image_pkg::sf_set_image_t sf_set_image_t;
  typedef kmr_sys_image_pkg::dir_entry_t dir_entry_t;

  function automatic bit sf_image_read(int socket, int slice, int cluster, int set,
                                       output sf_set_image_t image);
    return kmr_sys_image_pkg::kmr_sys_image_sf_read(socket, slice, cluster, set, image) != 0;
  endfunction

  function automatic void sf_image_write(int socket, int slice, int cluster, int set,
                                         sf_set_image_t image);
    kmr_sys_image_pkg::kmr_sys_image_sf_write(socket, slice, cluster, set, image);
  endfunction

  function automatic bit dir_image_read(int socket, int slice, int key, output dir_entry_t entry);
    return kmr_sys_image_pkg::kmr_sys_image_dir_read(socket, slice, key, entry) != 0;
  endfunction

  function automatic void dir_image_write(int socket, int slice, int key, dir_entry_t entry);
    kmr_sys_image_pkg::kmr_sys_image_dir_write(socket, slice, key, entry);
  endfunction

  // copies held by the core models, taken on request by the socket wrappers
  typedef struct {
    int socket;
    int cluster;
    int core;
    line_t line;
    int state;
  } copy_t;

  int snapshot_request = 0;
  int snapshot_done[SOCKETS_MAX][CLUSTERS];
  copy_t copies[$];

  // line construction following the recipe of the specification, with bits 1:0 choosing the slice
  function automatic bit [1:0] slice_of(line_t line);
    return `KMR_SLICE_OF(line);
  endfunction

  function automatic line_t with_slice(line_t line, int slice);
    line[1:0] = 2'b00;
    line[1:0] = slice_of(line) ^ slice[1:0];
    return line;
  endfunction

  function automatic int home_of(line_t line);
    return int'(line[`KMR_LINE_HOME]);
  endfunction

  function automatic bit [`KMR_SF_SET_W-1:0] sf_set_of(line_t line);
    return `KMR_SF_SET_OF(line);
  endfunction

  function automatic bit [`KMR_DIR_SET_W-1:0] dir_set_of(line_t line);
    return `KMR_DIR_SET_OF(line);
  endfunction

  // The index-th line of one snoop filter set of one slice, homed at home. The tag steps in the bits
  // above the set field, and the set field then cancels the hash of those bits.
  function automatic line_t sf_alias_line(int home, int slice, int set, int index);
    localparam int LOW = `KMR_SF_SET_W + 2;
    line_t line = '0;
    bit [`KMR_SF_SET_W-1:0] wanted = set[`KMR_SF_SET_W-1:0];
    bit [LINE_W-1:0] tag = LINE_W'(25'h1_2c00 + 25'(index) * 25'h0_00d5);
    line[37:LOW] = tag[37-LOW:0];
    line[LOW-1:2] = wanted ^ `KMR_SF_SET_OF(line);
    line[`KMR_LINE_HOME] = home[1:0];
    return with_slice(line, slice);
  endfunction

  // the index-th line of one directory set of one slice, homed at home
  function automatic line_t dir_alias_line(int home, int slice, int set, int index);
    localparam int LOW = `KMR_DIR_SET_W + 2;
    line_t line = '0;
    bit [`KMR_DIR_SET_W-1:0] wanted = set[`KMR_DIR_SET_W-1:0];
    bit [LINE_W-1:0] tag = LINE_W'(24'h12_3400 + 24'(index) * 24'h00_01b7);
    line[37:LOW] = tag[37-LOW:0];
    line[LOW-1:2] = wanted ^ `KMR_DIR_SET_OF(line);
    line[`KMR_LINE_HOME] = home[1:0];
    return with_slice(line, slice);
  endfunction

  // distinct lines of one home and slice, spread over sets
  function automatic line_t spread_line(int home, int slice, int index);
    line_t line;
    bit [63:0] value = 64'(index) * 64'h9e37_79b9_7f4a_7c15 + 64'h5157_0000_0000_0000 + 64'(home << 20);
    value = value ^ (value >> 29);
    line = value[LINE_W-1:0];
    line[`KMR_LINE_HOME] = home[1:0];
    return with_slice(line, slice);
  endfunction

  // A copy is covered by a valid way with its tag and presence bit (in O for E or M), or by a
  // broadcast way with a count. A copy of a line of another home needs the sharer bit of its socket
  // in the home directory (owned alone for E or M), or a broadcast way there.
  function automatic bit sf_covers(copy_t copy, output string found);
    int slice = int'(slice_of(copy.line));
    int set = int'(sf_set_of(copy.line));
    sf_set_image_t image;
    found = "no entry";
    if (!sf_image_read(copy.socket, slice, copy.cluster, set, image)) return 1'b0;
    for (int way = 0; way < `KMR_SF_WAYS; way++) begin
      bit [`KMR_SF_DATA_W-1:0] entry = image[way*`KMR_SF_DATA_W+:`KMR_SF_DATA_W];
      bit [  `KMR_SF_ST_W-1:0] state = entry[`KMR_SF_E_STATE];
      if (state == `KMR_SF_ST_BCAST && entry[`KMR_SF_E_TAG] != 0) return 1'b1;
      if (state == `KMR_SF_ST_INV || state == `KMR_SF_ST_BCAST) continue;
      if (entry[`KMR_SF_E_TAG] != `KMR_SF_TAG_OF(copy.line)) continue;
      found = $sformatf("way %0d presence %b state %0d", way, entry[`KMR_SF_E_PRESENCE], state);
      if (!entry[`KMR_SF_E_PRESENCE][copy.core]) return 1'b0;
      if (copy.state >= CORE_E && state != `KMR_SF_ST_O) return 1'b0;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit dir_covers(copy_t copy, output string found);
    int home = home_of(copy.line);
    int slice = int'(slice_of(copy.line));
    int set = int'(dir_set_of(copy.line));
    int link = (copy.socket - home + 3) % 4;
    found = "no entry";
    if (kmr_sys_image_pkg::kmr_sys_image_dir_is_broadcast(home, slice, set) != 0) return 1'b1;
    for (int way = 0; way < `KMR_DIR_WAYS; way++) begin
      int key = (set << `KMR_DIR_WAY_W) | way;
      dir_entry_t entry;
      if (!dir_image_read(home, slice, key, entry)) continue;
      if (entry[`KMR_DIR_E_STATE] == `KMR_DIR_ST_BCAST && entry[`KMR_DIR_E_TAG] != 0) return 1'b1;
      if (entry[`KMR_DIR_E_STATE] != `KMR_DIR_ST_VALID) continue;
      if (entry[`KMR_DIR_E_TAG] != `KMR_DIR_TAG_OF(copy.line)) continue;
      found = $sformatf("way %0d sharers %b owned %0d", way, entry[`KMR_DIR_E_SHARERS],
                        entry[`KMR_DIR_E_OWNED]);
      if (!entry[`KMR_DIR_E_SHARERS][link]) return 1'b0;
      if (copy.state >= CORE_E && (!entry[`KMR_DIR_E_OWNED] || entry[`KMR_DIR_E_SHARERS] != 3'(1 << link)))
        return 1'b0;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic string state_name(int state);
    case (state)
      CORE_I:  return "I";
      CORE_S:  return "S";
      CORE_E:  return "E";
      default: return "M";
    endcase
  endfunction

endpackage
