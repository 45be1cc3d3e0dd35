`include "kmr_defs.vh"

module kmr_top_contain (
    input clk,
    input rst,

    input sweep_done,
    input [`KMR_LINKS-1:0] cfg_link_enable,

    // a tracker entry waiting on the socket behind a link timed out
    input [`KMR_LINKS-1:0] s_timeout,

    // link layers
    input  [`KMR_LINKS-1:0] s_layer_up,
    input  [`KMR_LINKS-1:0] s_layer_down,
    output [`KMR_LINKS-1:0] m_contain,

    // the view of the slices, where a link disabled before any other containment also counts as up
    output [`KMR_LINKS-1:0] m_slice_link_up,

    // containment state for the registers
    output [`KMR_LINKS-1:0] m_contained,
    output [`KMR_LINKS-1:0] m_by_init,
    output [`KMR_LINKS-1:0] m_by_timeout,

    // one-cycle events, none for a link that software disabled first
    output [`KMR_LINKS-1:0] m_evt_down,
    output [`KMR_LINKS-1:0] m_evt_contain
);

  localparam LINKS = `KMR_LINKS;
  localparam LIMIT_W = $clog2(`KMR_LINK_INIT_TIMEOUT + 1);
  localparam [LIMIT_W-1:0] LIMIT = `KMR_LINK_INIT_TIMEOUT;

  // initialization limit, counted from the end of the sweep
  reg [LIMIT_W-1:0] timer_reg;
  reg expired_reg;
  wire expire;

  assign expire = sweep_done & ~expired_reg & (timer_reg == LIMIT - 1'b1);

  always @(posedge clk) begin
    if (rst) begin
      timer_reg   <= {LIMIT_W{1'b0}};
      expired_reg <= 1'b0;
    end else if (sweep_done & ~expired_reg) begin
      timer_reg   <= timer_reg + 1'b1;
      expired_reg <= expire;
    end
  end

  // per link state, all of it held until rst
  reg  [LINKS-1:0] ever_up_reg;
  reg  [LINKS-1:0] by_init_reg;
  reg  [LINKS-1:0] by_timeout_reg;
  reg  [LINKS-1:0] other_first_reg;
  reg  [LINKS-1:0] software_first_reg;
  reg  [LINKS-1:0] down_seen_reg;
  reg  [LINKS-1:0] contain_seen_reg;

  wire [LINKS-1:0] disabled;
  wire [LINKS-1:0] contained;
  wire [LINKS-1:0] init_fail;

  assign disabled  = ~cfg_link_enable;
  assign contained = s_layer_down | by_init_reg | by_timeout_reg;
  assign init_fail = {LINKS{expire}} & ~ever_up_reg & ~s_layer_up & ~contained & ~disabled;

  always @(posedge clk) begin
    if (rst) begin
      ever_up_reg <= {LINKS{1'b0}};
      by_init_reg <= {LINKS{1'b0}};
      by_timeout_reg <= {LINKS{1'b0}};
      other_first_reg <= {LINKS{1'b0}};
      software_first_reg <= {LINKS{1'b0}};
      down_seen_reg <= {LINKS{1'b0}};
      contain_seen_reg <= {LINKS{1'b0}};
    end else begin
      ever_up_reg <= ever_up_reg | s_layer_up;
      by_init_reg <= by_init_reg | init_fail;
      by_timeout_reg <= by_timeout_reg | (s_timeout & ~contained & ~disabled);
      other_first_reg <= other_first_reg | (contained & ~disabled & ~software_first_reg);
      software_first_reg <= software_first_reg | (disabled & ~contained & ~other_first_reg);
      down_seen_reg <= down_seen_reg | s_layer_down | disabled;
      contain_seen_reg <= contain_seen_reg | contained | disabled;
    end
  end

  assign m_contain = disabled | by_init_reg | by_timeout_reg;
  assign m_slice_link_up = s_layer_up | software_first_reg;
  assign m_contained = contained;
  assign m_by_init = by_init_reg;
  assign m_by_timeout = by_timeout_reg;
  assign m_evt_down = s_layer_down & ~down_seen_reg & ~disabled;
  assign m_evt_contain = contained & ~contain_seen_reg & ~disabled;

endmodule
