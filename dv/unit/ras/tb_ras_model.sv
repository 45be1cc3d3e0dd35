// register map of the bridge, written from the Registers section of the interface specification
class tb_ras_model;

  localparam int CLASSES = 12;
  localparam int LINKS = 3;
  localparam int PORTS = 4;
  localparam int GAP = 4000;

  // configuration
  bit [19:0] to_core;
  bit [19:0] to_snoop;
  bit [19:0] to_req;
  bit [15:0] replay;
  bit [15:0] retrain;
  bit [23:0] scrub;
  bit [15:0] hold;
  bit [2:0] link_enable;
  bit [11:0] irq_enable;
  bit [11:0] irq_status;
  bit inject_arm;
  bit inject_target;
  bit inject_double;
  bit [1:0] inject_slice;
  bit [1:0] inject_cluster;
  bit [5:0] inject_bit;
  bit perf_run;
  bit [31:0] perf_cycles;
  bit [31:0] perf_lookup[PORTS];

  // error logs
  bit log_valid[CLASSES];
  bit log_overflow[CLASSES];
  bit [15:0] log_count[CLASSES];
  bit [39:0] log_line[CLASSES];
  bit [28:0] log_info[CLASSES];

  // inputs as the registers show them
  bit [1:0] socket;
  bit sweep_done;
  bit home_open;
  bit [2:0] link_up;
  bit [2:0] link_down;
  bit [2:0] cleanup_done;
  bit [31:0] contain_core;
  bit [2:0] contain_link;
  bit [2:0] contain_timeout;
  bit [2:0] contain_init;

  function new();
    reset();
  endfunction

  function void reset();
    to_core = 16384;
    to_snoop = 24576;
    to_req = 32768;
    replay = 0;
    retrain = 0;
    scrub = 1024;
    hold = 128;
    link_enable = 3'h7;
    irq_enable = 0;
    irq_status = 0;
    inject_arm = 0;
    inject_target = 0;
    inject_double = 0;
    inject_slice = 0;
    inject_cluster = 0;
    inject_bit = 0;
    perf_run = 0;
    perf_cycles = 0;
    for (int port = 0; port < PORTS; port++) perf_lookup[port] = 0;
    for (int n = 0; n < CLASSES; n++) clear_log(n);
    sweep_done = 0;
    home_open = 0;
    link_up = 0;
    link_down = 0;
    cleanup_done = 0;
    contain_core = 0;
    contain_link = 0;
    contain_timeout = 0;
    contain_init = 0;
  endfunction

  function void clear_log(int n);
    log_valid[n] = 0;
    log_overflow[n] = 0;
    log_count[n] = 0;
    log_line[n] = 0;
    log_info[n] = 0;
  endfunction

  // HOLD in cycles must cover 18 x REPLAY + 2 x RETRAIN + 4,096 with the effective values
  function longint hold_needed(bit [15:0] replay_field, bit [15:0] retrain_field);
    longint replay_cycles = replay_field == 0 ? 1024 : replay_field;
    longint retrain_cycles = retrain_field == 0 ? 4096 : retrain_field;
    return 18 * replay_cycles + 2 * retrain_cycles + 4096;
  endfunction

  function bit irq();
    return (irq_status & irq_enable) != 0;
  endfunction

  function bit mapped(bit [11:0] address);
    if (address[1:0] != 0) return 0;
    case (address)
      12'h000, 12'h004, 12'h008, 12'h010, 12'h014, 12'h018, 12'h01C, 12'h020, 12'h024, 12'h028,
      12'h030, 12'h034, 12'h040, 12'h044, 12'h050, 12'h060, 12'h064, 12'h070, 12'h074, 12'h078,
      12'h07C:
      return 1;
      default: return address >= 12'h100 && address < 12'h100 + 16 * CLASSES;
    endcase
  endfunction

  function bit [31:0] read(bit [11:0] address);
    bit [31:0] value = 0;
    if (!mapped(address)) return 0;
    if (address >= 12'h100) begin
      int n = (address - 12'h100) / 16;
      case (address[3:2])
        0: value = {log_count[n], 14'd0, log_overflow[n], log_valid[n]};
        1: value = log_line[n][31:0];
        2: value = {24'd0, log_line[n][39:32]};
        3: value = {3'd0, log_info[n]};
      endcase
      return value;
    end
    case (address)
      12'h000: value = 32'h4B4D_0100;
      12'h004: value = 32'h0008_4430 + socket;
      12'h008: begin
        value[0] = sweep_done;
        value[1] = home_open;
        value[6:4] = link_up;
        value[10:8] = link_down;
        value[18:16] = cleanup_done;
      end
      12'h010: value = to_core;
      12'h014: value = to_snoop;
      12'h018: value = to_req;
      12'h01C: value = {retrain, replay};
      12'h020: value = scrub;
      12'h024: value = hold;
      12'h028: value = link_enable;
      12'h030: value = irq_enable;
      12'h034: value = irq_status;
      12'h040: value = contain_core;
      12'h044: begin
        // a link cleared in LINK_ENABLE is contained by software
        value[2:0]   = contain_link | ~link_enable;
        value[6:4]   = contain_timeout;
        value[10:8]  = contain_init;
        value[14:12] = ~link_enable;
      end
      12'h050: begin
        value[0] = inject_arm;
        value[1] = inject_target;
        value[2] = inject_double;
        value[5:4] = inject_slice;
        value[7:6] = inject_cluster;
        value[13:8] = inject_bit;
      end
      12'h060: value = perf_run;
      12'h064: value = perf_cycles;
      12'h070, 12'h074, 12'h078, 12'h07C: value = perf_lookup[(address-12'h070)/4];
      default: value = 0;
    endcase
    return value;
  endfunction

  // returns 1 for PSLVERR, and changes nothing then
  function bit write(bit [11:0] address, bit [31:0] data, bit [3:0] strobe, output bit perf_clear);
    bit [19:0] value20 = data[19:0];
    perf_clear = 0;
    if (!mapped(address)) return 1;
    if (strobe != 4'hF) return 1;
    if (address >= 12'h100) begin
      int n = (address - 12'h100) / 16;
      if (address[3:2] != 0) return 1;
      if (data[0]) begin
        clear_log(n);
      end else if (data[1]) begin
        log_overflow[n] = 0;
      end
      return 0;
    end
    case (address)
      12'h010: begin
        if (value20 < GAP || to_snoop < value20 + GAP) return 1;
        to_core = value20;
      end
      12'h014: begin
        if (value20 < to_core + GAP || to_req < value20 + GAP) return 1;
        to_snoop = value20;
      end
      12'h018: begin
        if (value20 < to_snoop + GAP) return 1;
        to_req = value20;
      end
      12'h01C: begin
        if (longint'(hold) * 4096 < hold_needed(data[15:0], data[31:16])) return 1;
        replay  = data[15:0];
        retrain = data[31:16];
      end
      12'h020: scrub = data[23:0];
      12'h024: begin
        if (data[15:0] == 0 || longint'(data[15:0]) * 4096 < hold_needed(replay, retrain)) return 1;
        hold = data[15:0];
      end
      12'h028: begin
        if ((data[2:0] & ~link_enable) != 0) return 1;
        link_enable = data[2:0];
      end
      12'h030: irq_enable = data[11:0];
      12'h034: irq_status = irq_status & ~data[11:0];
      12'h050: begin
        if (data[13:8] >= (data[1] ? 37 : 44)) return 1;
        inject_arm = data[0];
        inject_target = data[1];
        inject_double = data[2];
        inject_slice = data[5:4];
        inject_cluster = data[7:6];
        inject_bit = data[13:8];
      end
      12'h060: begin
        perf_run   = data[0];
        perf_clear = data[1];
      end
      default: return 1;
    endcase
    return 0;
  endfunction

  // count errors of class n in one cycle, the first with the line and source given
  function void log_event(int n, int count, bit [39:0] line, bit [28:0] info);
    for (int index = 0; index < count; index++) begin
      if (log_count[n] != 16'hFFFF) log_count[n]++;
      if (log_valid[n]) begin
        log_overflow[n] = 1;
      end else begin
        log_valid[n] = 1;
        log_line[n]  = line;
        log_info[n]  = info;
      end
    end
    irq_status[n] = 1;
  endfunction

endclass
