`include "kmr_defs.vh"

module kmr_ras #(
    parameter INFO_W   = 29,
    parameter EVENTS_W = 6
) (
    input clk,
    input rst,
    input [`KMR_SOCKET_W-1:0] socket_id,

    // register port
    input s_apb_psel,
    input s_apb_penable,
    input s_apb_pwrite,
    input [`KMR_APB_ADDR_W-1:0] s_apb_paddr,
    input [`KMR_APB_DATA_W-1:0] s_apb_pwdata,
    input [3:0] s_apb_pstrb,
    input [2:0] s_apb_pprot,
    output s_apb_pready,
    output [`KMR_APB_DATA_W-1:0] s_apb_prdata,
    output s_apb_pslverr,
    output irq,

    // errors per class and cycle with the line and source of the first, class n at [n*W +: W]
    input [`KMR_ERR_CLASSES*EVENTS_W-1:0] evt_count,
    input [`KMR_ERR_CLASSES*`KMR_LINE_W-1:0] evt_line,
    input [`KMR_ERR_CLASSES*INFO_W-1:0] evt_info,

    // status
    input sweep_done,
    input home_open,
    input [`KMR_LINKS-1:0] link_up,
    input [`KMR_LINKS-1:0] link_down,
    input [`KMR_LINKS-1:0] cleanup_done,

    // containment, core k of cluster c at bit 8c+k, set by one-cycle requests and held until rst
    input [`KMR_CLUSTERS*`KMR_CORES-1:0] contain_core_set,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] contain_core_mask,
    input [`KMR_LINKS-1:0] contain_link,
    input [`KMR_LINKS-1:0] contain_link_timeout,
    input [`KMR_LINKS-1:0] contain_link_init,

    // lookup made by slice s for a request of port k, bit 4s+k
    input [`KMR_SLICES*`KMR_CLUSTERS-1:0] perf_lookup,

    // the armed error has been injected
    input inject_done,

    // configuration
    output [23:0] cfg_timeout_core,
    output [23:0] cfg_timeout_snoop,
    output [23:0] cfg_timeout_req,
    output [15:0] cfg_replay_timeout,
    output [15:0] cfg_retrain_timeout,
    output [23:0] cfg_scrub_interval,
    output [15:0] cfg_hold,
    output [`KMR_LINKS-1:0] cfg_link_enable,
    output cfg_inject_arm,
    output cfg_inject_target,
    output cfg_inject_double,
    output [`KMR_SLICE_W-1:0] cfg_inject_slice,
    output [`KMR_CLUSTER_W-1:0] cfg_inject_cluster,
    output [5:0] cfg_inject_bit
);

  localparam CLASSES = `KMR_ERR_CLASSES;
  localparam LINE_W = `KMR_LINE_W;
  localparam LINKS = `KMR_LINKS;
  localparam CLUSTERS = `KMR_CLUSTERS;
  localparam ADDR_W = `KMR_APB_ADDR_W;
  localparam DATA_W = `KMR_APB_DATA_W;
  localparam TIMEOUT_W = 20;
  localparam NEED_W = 22;
  localparam HOLD_SHIFT = 12;
  localparam CYCLES_W = 32;

  // register offsets
  localparam [ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam [ADDR_W-1:0] ADDR_PARAM = 12'h004;
  localparam [ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam [ADDR_W-1:0] ADDR_TO_CORE = 12'h010;
  localparam [ADDR_W-1:0] ADDR_TO_SNOOP = 12'h014;
  localparam [ADDR_W-1:0] ADDR_TO_REQ = 12'h018;
  localparam [ADDR_W-1:0] ADDR_LINK_TIMEOUT = 12'h01C;
  localparam [ADDR_W-1:0] ADDR_SCRUB = 12'h020;
  localparam [ADDR_W-1:0] ADDR_HOLD = 12'h024;
  localparam [ADDR_W-1:0] ADDR_LINK_ENABLE = 12'h028;
  localparam [ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h030;
  localparam [ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h034;
  localparam [ADDR_W-1:0] ADDR_CONTAIN_CORE = 12'h040;
  localparam [ADDR_W-1:0] ADDR_CONTAIN_LINK = 12'h044;
  localparam [ADDR_W-1:0] ADDR_INJECT = 12'h050;
  localparam [ADDR_W-1:0] ADDR_PERF_CTRL = 12'h060;
  localparam [ADDR_W-1:0] ADDR_PERF_CYCLES = 12'h064;
  localparam [ADDR_W-1:0] ADDR_PERF_LOOKUP = 12'h070;
  localparam [ADDR_W-1:0] ADDR_LOG = 12'h100;

  // one-hot register selects
  localparam SEL_ID = 0;
  localparam SEL_PARAM = 1;
  localparam SEL_STATUS = 2;
  localparam SEL_TO_CORE = 3;
  localparam SEL_TO_SNOOP = 4;
  localparam SEL_TO_REQ = 5;
  localparam SEL_LINK_TIMEOUT = 6;
  localparam SEL_SCRUB = 7;
  localparam SEL_HOLD = 8;
  localparam SEL_LINK_ENABLE = 9;
  localparam SEL_IRQ_ENABLE = 10;
  localparam SEL_IRQ_STATUS = 11;
  localparam SEL_CONTAIN_CORE = 12;
  localparam SEL_CONTAIN_LINK = 13;
  localparam SEL_INJECT = 14;
  localparam SEL_PERF_CTRL = 15;
  localparam SEL_PERF_CYCLES = 16;
  localparam SEL_PERF_LOOKUP = 17;
  localparam SELECTS = SEL_PERF_LOOKUP + CLUSTERS;

  // log words
  localparam [1:0] LOG_STATUS = 2'd0;
  localparam [1:0] LOG_ADDR_LO = 2'd1;
  localparam [1:0] LOG_ADDR_HI = 2'd2;
  localparam [1:0] LOG_INFO = 2'd3;

  // identification
  localparam [DATA_W-1:0] ID_VALUE = 32'h4B4D_0100;
  localparam [3:0] PARAM_LINKS = `KMR_LINKS;
  localparam [3:0] PARAM_CLUSTERS = `KMR_CLUSTERS;
  localparam [3:0] PARAM_SLICES = `KMR_SLICES;
  localparam [3:0] PARAM_CORES = `KMR_CORES;

  // reset values and limits
  localparam [TIMEOUT_W-1:0] TO_CORE_RESET = 20'd16384;
  localparam [TIMEOUT_W-1:0] TO_SNOOP_RESET = 20'd24576;
  localparam [TIMEOUT_W-1:0] TO_REQ_RESET = 20'd32768;
  localparam [TIMEOUT_W:0] TIMEOUT_GAP = 21'd4000;
  localparam [23:0] SCRUB_RESET = 24'd1024;
  localparam [15:0] HOLD_RESET = 16'd128;
  localparam [15:0] REPLAY_DEFAULT = 16'd1024;
  localparam [15:0] RETRAIN_DEFAULT = 16'd4096;
  localparam [NEED_W-1:0] NEED_BASE = 22'd4096;
  localparam SF_ENTRY_W = `KMR_SF_ENTRY_W;
  localparam DIR_ENTRY_W = `KMR_DIR_ENTRY_W;
  localparam [5:0] SF_ENTRY_BITS = SF_ENTRY_W[5:0];
  localparam [5:0] DIR_ENTRY_BITS = DIR_ENTRY_W[5:0];

  // HOLD must cover 18 replay timeouts, 2 retrain timeouts and 4,096 cycles
  function automatic [NEED_W-1:0] link_need;
    input [15:0] replay;
    input [15:0] retrain;
    reg [NEED_W-1:0] replay_cycles;
    reg [NEED_W-1:0] retrain_cycles;
    begin
      replay_cycles = {6'd0, replay == 16'd0 ? REPLAY_DEFAULT : replay};
      retrain_cycles = {6'd0, retrain == 16'd0 ? RETRAIN_DEFAULT : retrain};
      link_need = (replay_cycles << 4) + (replay_cycles << 1) + (retrain_cycles << 1) + NEED_BASE;
    end
  endfunction

  localparam [NEED_W-1:0] LINK_NEED_RESET = 22'd30720;

  // setup phase, registered for the access phase that always follows it
  reg [SELECTS-1:0] select_reg;
  reg [CLASSES-1:0] log_select_reg;
  reg [1:0] log_word_reg;
  reg writable_reg;
  reg strobe_full_reg;
  reg [DATA_W-1:0] wdata_reg;
  reg [TIMEOUT_W:0] wdata_plus_gap_reg;
  reg wdata_below_gap_reg;
  reg wdata_hold_zero_reg;
  reg [NEED_W-1:0] wdata_link_need_reg;
  reg wdata_inject_bad_reg;
  reg access_next_reg;
  reg pwrite_reg;

  // configuration
  reg [TIMEOUT_W-1:0] to_core_reg;
  reg [TIMEOUT_W-1:0] to_snoop_reg;
  reg [TIMEOUT_W-1:0] to_req_reg;
  reg [TIMEOUT_W:0] core_plus_gap_reg;
  reg [TIMEOUT_W:0] snoop_plus_gap_reg;
  reg [15:0] replay_reg;
  reg [15:0] retrain_reg;
  reg [NEED_W-1:0] link_need_reg;
  reg [23:0] scrub_reg;
  reg [15:0] hold_reg;
  reg [LINKS-1:0] link_enable_reg;
  reg [CLASSES-1:0] irq_enable_reg;
  reg [CLASSES-1:0] irq_status_reg;
  reg inject_arm_reg;
  reg inject_done_reg;
  reg inject_target_reg;
  reg inject_double_reg;
  reg [`KMR_SLICE_W-1:0] inject_slice_reg;
  reg [`KMR_CLUSTER_W-1:0] inject_cluster_reg;
  reg [5:0] inject_bit_reg;
  reg perf_run_reg;

  // registered inputs
  reg [CLASSES*EVENTS_W-1:0] evt_count_reg;
  reg [CLASSES-1:0] evt_any_reg;
  reg [CLASSES*LINE_W-1:0] evt_line_reg;
  reg [CLASSES*INFO_W-1:0] evt_info_reg;
  reg sweep_done_reg;
  reg home_open_reg;
  reg [LINKS-1:0] link_up_reg;
  reg [LINKS-1:0] link_down_reg;
  reg [LINKS-1:0] cleanup_done_reg;
  reg [CLUSTERS*`KMR_CORES-1:0] contain_core_reg;
  reg [LINKS-1:0] contain_link_reg;
  reg [LINKS-1:0] contain_link_timeout_reg;
  reg [LINKS-1:0] contain_link_init_reg;

  // setup decode
  reg [SELECTS-1:0] select;
  reg [CLASSES-1:0] log_select;
  reg writable;

  // access
  reg value_refused;
  reg [DATA_W-1:0] register_value[0:SELECTS-1];
  reg [DATA_W-1:0] read_data;

  wire access;
  wire write;
  wire mapped;
  wire refused;
  wire write_ok;
  wire [SELECTS-1:0] write_select;
  wire [CLASSES-1:0] log_clear;
  wire [CLASSES-1:0] log_clear_overflow;
  wire perf_clear;
  wire [CYCLES_W-1:0] perf_cycles;
  wire [CLUSTERS*CYCLES_W-1:0] perf_lookup_count;
  wire [CLASSES-1:0] log_valid;
  wire [CLASSES-1:0] log_overflow;
  wire [CLASSES*16-1:0] log_count;
  wire [CLASSES*LINE_W-1:0] log_line;
  wire [CLASSES*INFO_W-1:0] log_info;
  wire [2:0] unused_pprot;
  wire [CLUSTERS-1:0] lookup_select;
  wire [CLASSES-1:0] log_row_select;
  wire [CLASSES-1:0] evt_any;

  assign unused_pprot = s_apb_pprot;

  // address decode
  genvar row;
  generate
    for (row = 0; row < CLASSES; row = row + 1) begin : g_evt_any
      assign evt_any[row] = evt_count[row*EVENTS_W+:EVENTS_W] != {EVENTS_W{1'b0}};
    end
    for (row = 0; row < CLUSTERS; row = row + 1) begin : g_lookup_select
      localparam [ADDR_W-1:0] ADDRESS = ADDR_PERF_LOOKUP + 4 * row;
      assign lookup_select[row] = s_apb_paddr == ADDRESS;
    end
    for (row = 0; row < CLASSES; row = row + 1) begin : g_log_select
      localparam [ADDR_W-1:0] ADDRESS = ADDR_LOG + 16 * row;
      assign log_row_select[row] = s_apb_paddr[ADDR_W-1:4] == ADDRESS[ADDR_W-1:4];
    end
  endgenerate

  always @* begin : p_decode
    integer index;
    select = {SELECTS{1'b0}};
    log_select = {CLASSES{1'b0}};
    select[SEL_ID] = s_apb_paddr == ADDR_ID;
    select[SEL_PARAM] = s_apb_paddr == ADDR_PARAM;
    select[SEL_STATUS] = s_apb_paddr == ADDR_STATUS;
    select[SEL_TO_CORE] = s_apb_paddr == ADDR_TO_CORE;
    select[SEL_TO_SNOOP] = s_apb_paddr == ADDR_TO_SNOOP;
    select[SEL_TO_REQ] = s_apb_paddr == ADDR_TO_REQ;
    select[SEL_LINK_TIMEOUT] = s_apb_paddr == ADDR_LINK_TIMEOUT;
    select[SEL_SCRUB] = s_apb_paddr == ADDR_SCRUB;
    select[SEL_HOLD] = s_apb_paddr == ADDR_HOLD;
    select[SEL_LINK_ENABLE] = s_apb_paddr == ADDR_LINK_ENABLE;
    select[SEL_IRQ_ENABLE] = s_apb_paddr == ADDR_IRQ_ENABLE;
    select[SEL_IRQ_STATUS] = s_apb_paddr == ADDR_IRQ_STATUS;
    select[SEL_CONTAIN_CORE] = s_apb_paddr == ADDR_CONTAIN_CORE;
    select[SEL_CONTAIN_LINK] = s_apb_paddr == ADDR_CONTAIN_LINK;
    select[SEL_INJECT] = s_apb_paddr == ADDR_INJECT;
    select[SEL_PERF_CTRL] = s_apb_paddr == ADDR_PERF_CTRL;
    select[SEL_PERF_CYCLES] = s_apb_paddr == ADDR_PERF_CYCLES;
    for (index = 0; index < CLUSTERS; index = index + 1) begin
      select[SEL_PERF_LOOKUP+index] = lookup_select[index];
    end
    log_select = log_row_select & {CLASSES{s_apb_paddr[1:0] == 2'b00}};

    // RW and RW1C registers and the W1C status word of each log
    writable = select[SEL_TO_CORE] | select[SEL_TO_SNOOP] | select[SEL_TO_REQ]
        | select[SEL_LINK_TIMEOUT] | select[SEL_SCRUB] | select[SEL_HOLD]
        | select[SEL_LINK_ENABLE] | select[SEL_IRQ_ENABLE] | select[SEL_IRQ_STATUS]
        | select[SEL_INJECT] | select[SEL_PERF_CTRL]
        | (|log_select & s_apb_paddr[3:2] == LOG_STATUS);
  end

  // setup registers, the refusal sums are formed here so the access phase only compares
  always @(posedge clk) begin
    pwrite_reg <= s_apb_pwrite;
    select_reg <= select;
    log_select_reg <= log_select;
    log_word_reg <= s_apb_paddr[3:2];
    writable_reg <= writable;
    strobe_full_reg <= s_apb_pstrb == 4'hF;
    wdata_reg <= s_apb_pwdata;
    wdata_plus_gap_reg <= {1'b0, s_apb_pwdata[TIMEOUT_W-1:0]} + TIMEOUT_GAP;
    wdata_below_gap_reg <= {1'b0, s_apb_pwdata[TIMEOUT_W-1:0]} < TIMEOUT_GAP;
    wdata_hold_zero_reg <= s_apb_pwdata[15:0] == 16'd0;
    wdata_link_need_reg <= link_need(s_apb_pwdata[15:0], s_apb_pwdata[31:16]);
    wdata_inject_bad_reg <= s_apb_pwdata[13:8]
        >= (s_apb_pwdata[1] ? DIR_ENTRY_BITS : SF_ENTRY_BITS);
  end

  // access phase, no wait states
  assign access = s_apb_psel & s_apb_penable & ~rst;
  assign write  = access & s_apb_pwrite;
  assign mapped = |select_reg | |log_select_reg;

  always @* begin
    value_refused = 1'b0;
    if (select_reg[SEL_TO_CORE]) begin
      value_refused = wdata_below_gap_reg | ({1'b0, to_snoop_reg} < wdata_plus_gap_reg);
    end
    if (select_reg[SEL_TO_SNOOP]) begin
      value_refused = ({1'b0, wdata_reg[TIMEOUT_W-1:0]} < core_plus_gap_reg)
          | ({1'b0, to_req_reg} < wdata_plus_gap_reg);
    end
    if (select_reg[SEL_TO_REQ]) begin
      value_refused = {1'b0, wdata_reg[TIMEOUT_W-1:0]} < snoop_plus_gap_reg;
    end
    if (select_reg[SEL_HOLD]) begin
      value_refused = wdata_hold_zero_reg
          | ({wdata_reg[15:0], {HOLD_SHIFT{1'b0}}} < {6'd0, link_need_reg});
    end
    if (select_reg[SEL_LINK_TIMEOUT]) begin
      value_refused = {hold_reg, {HOLD_SHIFT{1'b0}}} < {6'd0, wdata_link_need_reg};
    end
    if (select_reg[SEL_LINK_ENABLE]) begin
      value_refused = |(wdata_reg[LINKS-1:0] & ~link_enable_reg);
    end
    if (select_reg[SEL_INJECT]) begin
      value_refused = wdata_inject_bad_reg;
    end
  end

  assign refused = ~writable_reg | value_refused;
  assign write_ok = write & mapped & strobe_full_reg & ~refused;
  assign write_select = select_reg & {SELECTS{write_ok}};
  assign log_clear = log_select_reg & {CLASSES{write_ok & wdata_reg[0]}};
  assign log_clear_overflow = log_select_reg & {CLASSES{write_ok & wdata_reg[1]}};
  assign perf_clear = write_select[SEL_PERF_CTRL] & wdata_reg[1];

  // An access phase follows every setup phase and a waiting access. The response is gated by this
  // flag instead of PENABLE, so that no path runs from an input of the port to its outputs.
  always @(posedge clk) begin
    access_next_reg <= s_apb_psel & ~(s_apb_penable & s_apb_pready);
  end

  assign s_apb_pready = ~rst;
  assign s_apb_pslverr = access_next_reg & ~rst
      & (~mapped | (pwrite_reg & (~strobe_full_reg | refused)));
  assign s_apb_prdata = access_next_reg & ~rst ? read_data : {DATA_W{1'b0}};

  // registered inputs
  always @(posedge clk) begin
    if (rst) begin
      evt_count_reg <= {(CLASSES * EVENTS_W) {1'b0}};
      evt_any_reg <= {CLASSES{1'b0}};
      sweep_done_reg <= 1'b0;
      home_open_reg <= 1'b0;
      link_up_reg <= {LINKS{1'b0}};
      link_down_reg <= {LINKS{1'b0}};
      cleanup_done_reg <= {LINKS{1'b0}};
      contain_core_reg <= {(CLUSTERS * `KMR_CORES) {1'b0}};
      contain_link_reg <= {LINKS{1'b0}};
      contain_link_timeout_reg <= {LINKS{1'b0}};
      contain_link_init_reg <= {LINKS{1'b0}};
    end else begin
      evt_count_reg <= evt_count;
      evt_any_reg <= evt_any;
      sweep_done_reg <= sweep_done;
      home_open_reg <= home_open;
      link_up_reg <= link_up;
      link_down_reg <= link_down;
      cleanup_done_reg <= cleanup_done;
      contain_core_reg <= contain_core_reg | contain_core_set;
      contain_link_reg <= contain_link;
      contain_link_timeout_reg <= contain_link_timeout;
      contain_link_init_reg <= contain_link_init;
    end
    evt_line_reg <= evt_line;
    evt_info_reg <= evt_info;
  end

  // configuration registers
  always @(posedge clk) begin
    if (rst) begin
      to_core_reg <= TO_CORE_RESET;
      to_snoop_reg <= TO_SNOOP_RESET;
      to_req_reg <= TO_REQ_RESET;
      core_plus_gap_reg <= {1'b0, TO_CORE_RESET} + TIMEOUT_GAP;
      snoop_plus_gap_reg <= {1'b0, TO_SNOOP_RESET} + TIMEOUT_GAP;
      replay_reg <= 16'd0;
      retrain_reg <= 16'd0;
      link_need_reg <= LINK_NEED_RESET;
      scrub_reg <= SCRUB_RESET;
      hold_reg <= HOLD_RESET;
      link_enable_reg <= {LINKS{1'b1}};
      irq_enable_reg <= {CLASSES{1'b0}};
      irq_status_reg <= {CLASSES{1'b0}};
      inject_arm_reg <= 1'b0;
      inject_done_reg <= 1'b0;
      inject_target_reg <= 1'b0;
      inject_double_reg <= 1'b0;
      inject_slice_reg <= {`KMR_SLICE_W{1'b0}};
      inject_cluster_reg <= {`KMR_CLUSTER_W{1'b0}};
      inject_bit_reg <= 6'd0;
      perf_run_reg <= 1'b0;
    end else begin
      if (write_select[SEL_TO_CORE]) begin
        to_core_reg <= wdata_reg[TIMEOUT_W-1:0];
      end
      if (write_select[SEL_TO_SNOOP]) begin
        to_snoop_reg <= wdata_reg[TIMEOUT_W-1:0];
      end
      if (write_select[SEL_TO_REQ]) begin
        to_req_reg <= wdata_reg[TIMEOUT_W-1:0];
      end

      // sums for the next access, which comes two cycles after a write at the earliest
      core_plus_gap_reg <= {1'b0, to_core_reg} + TIMEOUT_GAP;
      snoop_plus_gap_reg <= {1'b0, to_snoop_reg} + TIMEOUT_GAP;
      link_need_reg <= link_need(replay_reg, retrain_reg);

      if (write_select[SEL_LINK_TIMEOUT]) begin
        replay_reg  <= wdata_reg[15:0];
        retrain_reg <= wdata_reg[31:16];
      end
      if (write_select[SEL_SCRUB]) begin
        scrub_reg <= wdata_reg[23:0];
      end
      if (write_select[SEL_HOLD]) begin
        hold_reg <= wdata_reg[15:0];
      end
      if (write_select[SEL_LINK_ENABLE]) begin
        link_enable_reg <= wdata_reg[LINKS-1:0];
      end
      if (write_select[SEL_IRQ_ENABLE]) begin
        irq_enable_reg <= wdata_reg[CLASSES-1:0];
      end

      // a class logged in the cycle of its clear stays set
      irq_status_reg <= (irq_status_reg
          & ~(wdata_reg[CLASSES-1:0] & {CLASSES{write_select[SEL_IRQ_STATUS]}})) | evt_any_reg;

      inject_done_reg <= inject_done;
      if (write_select[SEL_INJECT]) begin
        inject_arm_reg <= wdata_reg[0];
        inject_target_reg <= wdata_reg[1];
        inject_double_reg <= wdata_reg[2];
        inject_slice_reg <= wdata_reg[5:4];
        inject_cluster_reg <= wdata_reg[7:6];
        inject_bit_reg <= wdata_reg[13:8];
      end else if (inject_done) begin
        inject_arm_reg <= 1'b0;
      end

      if (write_select[SEL_PERF_CTRL]) begin
        perf_run_reg <= wdata_reg[0];
      end
    end
  end

  // performance counters
  kmr_ras_perf #(
      .CYCLES_W(CYCLES_W)
  ) u_perf (
      .clk(clk),
      .rst(rst),
      .s_lookup(perf_lookup),
      .s_run(perf_run_reg),
      .s_clear(perf_clear),
      .m_cycles(perf_cycles),
      .m_lookups(perf_lookup_count)
  );

  // error logs
  genvar class_number;
  generate
    for (class_number = 0; class_number < CLASSES; class_number = class_number + 1) begin : g_log
      kmr_ras_log #(
          .INFO_W  (INFO_W),
          .EVENTS_W(EVENTS_W)
      ) u_log (
          .clk(clk),
          .rst(rst),
          .s_event_count(evt_count_reg[class_number*EVENTS_W+:EVENTS_W]),
          .s_event_line(evt_line_reg[class_number*LINE_W+:LINE_W]),
          .s_event_info(evt_info_reg[class_number*INFO_W+:INFO_W]),
          .s_clear(log_clear[class_number]),
          .s_clear_overflow(log_clear_overflow[class_number]),
          .m_valid(log_valid[class_number]),
          .m_overflow(log_overflow[class_number]),
          .m_count(log_count[class_number*16+:16]),
          .m_line(log_line[class_number*LINE_W+:LINE_W]),
          .m_info(log_info[class_number*INFO_W+:INFO_W])
      );
    end
  endgenerate

  // read data
  always @* begin : p_read
    integer index;
    integer class_index;
    reg [DATA_W-1:0] log_word;

    for (index = 0; index < SELECTS; index = index + 1) begin
      register_value[index] = {DATA_W{1'b0}};
    end
    register_value[SEL_ID] = ID_VALUE;
    register_value[SEL_PARAM][`KMR_SOCKET_W-1:0] = socket_id;
    register_value[SEL_PARAM][7:4] = PARAM_LINKS;
    register_value[SEL_PARAM][11:8] = PARAM_CLUSTERS;
    register_value[SEL_PARAM][15:12] = PARAM_SLICES;
    register_value[SEL_PARAM][19:16] = PARAM_CORES;
    register_value[SEL_STATUS][0] = sweep_done_reg;
    register_value[SEL_STATUS][1] = home_open_reg;
    register_value[SEL_STATUS][6:4] = link_up_reg;
    register_value[SEL_STATUS][10:8] = link_down_reg;
    register_value[SEL_STATUS][18:16] = cleanup_done_reg;
    register_value[SEL_TO_CORE][TIMEOUT_W-1:0] = to_core_reg;
    register_value[SEL_TO_SNOOP][TIMEOUT_W-1:0] = to_snoop_reg;
    register_value[SEL_TO_REQ][TIMEOUT_W-1:0] = to_req_reg;
    register_value[SEL_LINK_TIMEOUT] = {retrain_reg, replay_reg};
    register_value[SEL_SCRUB][23:0] = scrub_reg;
    register_value[SEL_HOLD][15:0] = hold_reg;
    register_value[SEL_LINK_ENABLE][LINKS-1:0] = link_enable_reg;
    register_value[SEL_IRQ_ENABLE][CLASSES-1:0] = irq_enable_reg;
    register_value[SEL_IRQ_STATUS][CLASSES-1:0] = irq_status_reg;
    register_value[SEL_CONTAIN_CORE] = contain_core_reg;
    register_value[SEL_CONTAIN_LINK][2:0] = contain_link_reg | ~link_enable_reg;
    register_value[SEL_CONTAIN_LINK][6:4] = contain_link_timeout_reg;
    register_value[SEL_CONTAIN_LINK][10:8] = contain_link_init_reg;
    register_value[SEL_CONTAIN_LINK][14:12] = ~link_enable_reg;
    register_value[SEL_INJECT][0] = inject_arm_reg;
    register_value[SEL_INJECT][1] = inject_target_reg;
    register_value[SEL_INJECT][2] = inject_double_reg;
    register_value[SEL_INJECT][5:4] = inject_slice_reg;
    register_value[SEL_INJECT][7:6] = inject_cluster_reg;
    register_value[SEL_INJECT][13:8] = inject_bit_reg;
    register_value[SEL_PERF_CTRL][0] = perf_run_reg;
    register_value[SEL_PERF_CYCLES] = perf_cycles;
    for (index = 0; index < CLUSTERS; index = index + 1) begin
      register_value[SEL_PERF_LOOKUP+index] = perf_lookup_count[index*CYCLES_W+:CYCLES_W];
    end

    read_data = {DATA_W{1'b0}};
    for (index = 0; index < SELECTS; index = index + 1) begin
      read_data = read_data | (register_value[index] & {DATA_W{select_reg[index]}});
    end
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
      log_word = {DATA_W{1'b0}};
      case (log_word_reg)
        LOG_STATUS: begin
          log_word[0] = log_valid[class_index];
          log_word[1] = log_overflow[class_index];
          log_word[31:16] = log_count[class_index*16+:16];
        end
        LOG_ADDR_LO: log_word = log_line[class_index*LINE_W+:32];
        LOG_ADDR_HI: log_word[LINE_W-33:0] = log_line[class_index*LINE_W+32+:LINE_W-32];
        LOG_INFO: log_word[INFO_W-1:0] = log_info[class_index*INFO_W+:INFO_W];
        default: log_word = {DATA_W{1'b0}};
      endcase
      read_data = read_data | (log_word & {DATA_W{log_select_reg[class_index]}});
    end
  end

  assign irq = ~rst & |(irq_status_reg & irq_enable_reg);
  assign contain_core_mask = contain_core_reg;

  // configuration outputs
  assign cfg_timeout_core = {{(24 - TIMEOUT_W) {1'b0}}, to_core_reg};
  assign cfg_timeout_snoop = {{(24 - TIMEOUT_W) {1'b0}}, to_snoop_reg};
  assign cfg_timeout_req = {{(24 - TIMEOUT_W) {1'b0}}, to_req_reg};
  assign cfg_replay_timeout = replay_reg;
  assign cfg_retrain_timeout = retrain_reg;
  assign cfg_scrub_interval = scrub_reg;
  assign cfg_hold = hold_reg;
  assign cfg_link_enable = link_enable_reg;
  // The arrays inject once per rising ARM, so ARM is held low for the cycle after a done even when a
  // write in the cycle of the done armed it again.
  assign cfg_inject_arm = inject_arm_reg & ~inject_done_reg;
  assign cfg_inject_target = inject_target_reg;
  assign cfg_inject_double = inject_double_reg;
  assign cfg_inject_slice = inject_slice_reg;
  assign cfg_inject_cluster = inject_cluster_reg;
  assign cfg_inject_bit = inject_bit_reg;

endmodule
