`include "kmr_defs.vh"

module kmr_slice_events (
    input clk,
    input rst,

    // timeouts and lost lines of the units, the home's taken at once
    input s_home_timeout_valid,
    output s_home_timeout_ready,
    input [`KMR_LINK_W-1:0] s_home_timeout_link,
    input [`KMR_LINE_W-1:0] s_home_timeout_line,
    input s_home_lost_valid,
    input [`KMR_LINE_W-1:0] s_home_lost_line,
    input s_remote_timeout_valid,
    output s_remote_timeout_ready,
    input [`KMR_LINK_W-1:0] s_remote_timeout_link,
    input [`KMR_LINE_W-1:0] s_remote_timeout_line,
    input s_remote_lost_valid,
    output s_remote_lost_ready,
    input [`KMR_LINE_W-1:0] s_remote_lost_line,
    input s_engine_timeout_valid,
    output s_engine_timeout_ready,
    input [`KMR_CLUSTER_W-1:0] s_engine_timeout_cluster,
    input [`KMR_CORE_W-1:0] s_engine_timeout_core,
    input [`KMR_LINE_W-1:0] s_engine_timeout_line,
    input s_engine_lost_valid,
    output s_engine_lost_ready,
    input [`KMR_LINE_W-1:0] s_engine_lost_line,

    // containment, protocol errors and injection of the units
    input [`KMR_LINKS-1:0] s_home_contain,
    input [`KMR_LINKS-1:0] s_remote_contain,
    input [`KMR_HOME_ERR_SOURCES-1:0] s_home_protocol,
    input [`KMR_REMOTE_ERR_SOURCES-1:0] s_remote_protocol,
    input [`KMR_ENGINE_ERR_SOURCES-1:0] s_engine_protocol,
    input s_home_inject_done,
    input s_engine_inject_done,

    // poisoned Data taken by the remote side, and poisoned snoop answers and writebacks taken by
    // the home, each from a link
    input s_engine_poison,
    input [`KMR_LINK_W-1:0] s_engine_poison_link,
    input [`KMR_LINE_W-1:0] s_engine_poison_line,
    input s_home_poison,
    input [`KMR_LINK_W-1:0] s_home_poison_link,
    input [`KMR_LINE_W-1:0] s_home_poison_line,

    output [`KMR_LINKS-1:0] m_contain_link,
    output m_err_timeout,
    output [1:0] m_err_timeout_level,
    output [`KMR_LINK_W-1:0] m_err_timeout_link,
    output [`KMR_CLUSTER_W-1:0] m_err_timeout_cluster,
    output [`KMR_CORE_W-1:0] m_err_timeout_core,
    output [`KMR_LINE_W-1:0] m_err_timeout_line,
    output m_err_poison_lost,
    output [`KMR_LINE_W-1:0] m_err_poison_lost_line,
    output [1:0] m_err_poison_link,
    output [`KMR_LINK_W-1:0] m_err_poison_link_id,
    output [`KMR_LINE_W-1:0] m_err_poison_link_line,
    output [`KMR_SLICE_ERR_W-1:0] m_err_protocol,
    output m_inject_done
);

  localparam LINK_W = `KMR_LINK_W;
  localparam LINKS = `KMR_LINKS;
  localparam LINE_W = `KMR_LINE_W;
  localparam [1:0] LEVEL_CORE = 2'd0;
  localparam [1:0] LEVEL_SOCKET = 2'd1;
  localparam [1:0] LEVEL_REQUEST = 2'd2;
  localparam PROTOCOL_W = `KMR_SLICE_ERR_W;
  localparam PROTOCOL_SOURCES = `KMR_SLICE_ERR_SOURCES;

  // timeout and lost-line events, the home's first because its own cannot wait, the engine's last
  reg [LINKS-1:0] contain_reg;
  reg timeout_reg;
  reg [1:0] timeout_level_reg;
  reg [LINK_W-1:0] timeout_link_reg;
  reg [`KMR_CLUSTER_W-1:0] timeout_cluster_reg;
  reg [`KMR_CORE_W-1:0] timeout_core_reg;
  reg [LINE_W-1:0] timeout_line_reg;
  reg lost_reg;
  reg [LINE_W-1:0] lost_line_reg;

  wire core_timeout = ~s_home_timeout_valid & ~s_remote_timeout_valid;

  assign s_home_timeout_ready = 1'b1;
  assign s_remote_timeout_ready = ~s_home_timeout_valid;
  assign s_engine_timeout_ready = core_timeout;
  assign s_remote_lost_ready = ~s_home_lost_valid;
  assign s_engine_lost_ready = ~s_home_lost_valid & ~s_remote_lost_valid;

  always @(posedge clk) begin
    if (rst) begin
      contain_reg <= {LINKS{1'b0}};
      timeout_reg <= 1'b0;
      lost_reg <= 1'b0;
    end else begin
      contain_reg <= s_remote_contain | s_home_contain;
      timeout_reg <= s_home_timeout_valid | s_remote_timeout_valid | s_engine_timeout_valid;
      lost_reg <= s_home_lost_valid | s_remote_lost_valid | s_engine_lost_valid;
    end
    timeout_level_reg <= s_home_timeout_valid ? LEVEL_SOCKET
        : s_remote_timeout_valid ? LEVEL_REQUEST : LEVEL_CORE;
    timeout_link_reg <= s_home_timeout_valid ? s_home_timeout_link
        : s_remote_timeout_valid ? s_remote_timeout_link : {LINK_W{1'b0}};
    timeout_cluster_reg <= core_timeout ? s_engine_timeout_cluster : {`KMR_CLUSTER_W{1'b0}};
    timeout_core_reg <= core_timeout ? s_engine_timeout_core : {`KMR_CORE_W{1'b0}};
    timeout_line_reg <= s_home_timeout_valid ? s_home_timeout_line
        : s_remote_timeout_valid ? s_remote_timeout_line : s_engine_timeout_line;
    lost_line_reg <= s_home_lost_valid ? s_home_lost_line
        : s_remote_lost_valid ? s_remote_lost_line : s_engine_lost_line;
  end

  assign m_contain_link = contain_reg;
  assign m_err_timeout = timeout_reg;
  assign m_err_timeout_level = timeout_level_reg;
  assign m_err_timeout_link = timeout_link_reg;
  assign m_err_timeout_cluster = timeout_cluster_reg;
  assign m_err_timeout_core = timeout_core_reg;
  assign m_err_timeout_line = timeout_line_reg;
  assign m_err_poison_lost = lost_reg;
  assign m_err_poison_lost_line = lost_line_reg;

  // poison from links, both counted when they meet and the home's line kept
  reg [1:0] poison_link_reg;
  reg [LINK_W-1:0] poison_link_id_reg;
  reg [LINE_W-1:0] poison_link_line_reg;

  always @(posedge clk) begin
    if (rst) begin
      poison_link_reg <= 2'd0;
    end else begin
      poison_link_reg <= {1'b0, s_engine_poison} + {1'b0, s_home_poison};
    end
    poison_link_id_reg   <= s_home_poison ? s_home_poison_link : s_engine_poison_link;
    poison_link_line_reg <= s_home_poison ? s_home_poison_line : s_engine_poison_line;
  end

  assign m_err_poison_link = poison_link_reg;
  assign m_err_poison_link_id = poison_link_id_reg;
  assign m_err_poison_link_line = poison_link_line_reg;

  assign m_inject_done = s_engine_inject_done | s_home_inject_done;

  // protocol errors of the cycle, one from each source that found one
  wire [PROTOCOL_W-1:0] protocol_next;
  reg  [PROTOCOL_W-1:0] protocol_reg;

  kmr_count_ones #(
      .WIDTH  (PROTOCOL_SOURCES),
      .COUNT_W(PROTOCOL_W)
  ) u_protocol (
      .s_vector({s_home_protocol, s_remote_protocol, s_engine_protocol}),
      .m_count (protocol_next)
  );

  always @(posedge clk) begin
    if (rst) begin
      protocol_reg <= {PROTOCOL_W{1'b0}};
    end else begin
      protocol_reg <= protocol_next;
    end
  end

  assign m_err_protocol = protocol_reg;

endmodule
