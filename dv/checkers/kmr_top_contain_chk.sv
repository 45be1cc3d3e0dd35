`include "kmr_defs.vh"

module kmr_top_contain_chk (
    input logic clk,
    input logic rst,
    input logic sweep_done,
    input logic [`KMR_LINKS-1:0] cfg_link_enable,
    input logic [`KMR_LINKS-1:0] s_timeout,
    input logic [`KMR_LINKS-1:0] s_layer_up,
    input logic [`KMR_LINKS-1:0] s_layer_down,
    input logic [`KMR_LINKS-1:0] m_contain,
    input logic [`KMR_LINKS-1:0] m_slice_link_up,
    input logic [`KMR_LINKS-1:0] m_contained,
    input logic [`KMR_LINKS-1:0] m_by_init,
    input logic [`KMR_LINKS-1:0] m_by_timeout,
    input logic [`KMR_LINKS-1:0] m_evt_down,
    input logic [`KMR_LINKS-1:0] m_evt_contain
);

  localparam int LINKS = `KMR_LINKS;
  localparam longint LIMIT = `KMR_LINK_INIT_TIMEOUT;

  // history since reset: cycles counted since the sweep ended, links ever up, events already given,
  // and links that software disabled before any other containment
  longint since_sweep;
  logic [LINKS-1:0] ever_up;
  logic [LINKS-1:0] downs_logged;
  logic [LINKS-1:0] contains_logged;
  logic [LINKS-1:0] software_first;
  logic [LINKS-1:0] contained_first;

  always_ff @(posedge clk) begin
    if (rst) begin
      since_sweep <= 0;
      ever_up <= '0;
      downs_logged <= '0;
      contains_logged <= '0;
      software_first <= '0;
      contained_first <= '0;
    end else begin
      if (sweep_done) since_sweep <= since_sweep + 1;
      ever_up <= ever_up | s_layer_up;
      downs_logged <= downs_logged | m_evt_down;
      contains_logged <= contains_logged | m_evt_contain;
      software_first <= software_first | (~cfg_link_enable & ~m_contained & ~contained_first);
      contained_first <= contained_first | (m_contained & cfg_link_enable & ~software_first);
    end
  end

  // inputs, each held until reset
  a_sweep_sticky :
  assert property (@(posedge clk) disable iff (rst) sweep_done |=> sweep_done);
  for (genvar link = 0; link < LINKS; link++) begin : g_link
    a_disable_sticky :
    assert property (@(posedge clk) disable iff (rst) !cfg_link_enable[link] |=> !cfg_link_enable[link]);
    a_layer_down_sticky :
    assert property (@(posedge clk) disable iff (rst) s_layer_down[link] |=> s_layer_down[link]);

    // containment lasts until reset
    a_contained_sticky :
    assert property (@(posedge clk) disable iff (rst) m_contained[link] |=> m_contained[link]);
  end

  a_by_init_contained :
  assert property (@(posedge clk) disable iff (rst) (m_by_init & ~m_contained) == '0);
  a_contain_disabled :
  assert property (@(posedge clk) disable iff (rst) (~cfg_link_enable & ~m_contain) == '0);
  a_contain_by_init :
  assert property (@(posedge clk) disable iff (rst) (m_by_init & ~m_contain) == '0);

  // a timeout contains a link that nothing else has contained
  a_by_timeout_contained :
  assert property (@(posedge clk) disable iff (rst) (m_by_timeout & ~m_contain) == '0);
  a_by_timeout_cause :
  assert property (@(posedge clk) disable iff (rst) (m_by_timeout & ~$past(
      m_by_timeout
  ) & ~$past(
      s_timeout
  )) == '0);
  a_by_timeout_first :
  assert property (@(posedge clk) disable iff (rst) (m_by_timeout & ~$past(
      m_by_timeout
  ) & $past(
      m_contained | ~cfg_link_enable
  )) == '0);

  // the initialization limit, counted from the end of the sweep, for links never up
  a_by_init_never_up :
  assert property (@(posedge clk) disable iff (rst) (m_by_init & ever_up) == 0);
  a_by_init_not_early :
  assert property (@(posedge clk) disable iff (rst) m_by_init != 0 |-> since_sweep >= LIMIT);
  a_limit_reached :
  assert property (@(posedge clk) disable iff (rst)
      since_sweep == LIMIT |-> (ever_up | m_contained | ~cfg_link_enable) == '1);

  // the slices see a link disabled first as up
  a_slice_view :
  assert property (@(posedge clk) disable iff (rst)
      m_slice_link_up == (s_layer_up | software_first));

  // each event at most once, none for a link disabled first
  a_down_once :
  assert property (@(posedge clk) disable iff (rst) (m_evt_down & downs_logged) == 0);
  a_contain_once :
  assert property (@(posedge clk) disable iff (rst) (m_evt_contain & contains_logged) == 0);
  a_down_event_cause :
  assert property (@(posedge clk) disable iff (rst) (m_evt_down & ~s_layer_down) == '0);
  a_contain_event_cause :
  assert property (@(posedge clk) disable iff (rst) (m_evt_contain & ~m_contained) == '0);
  a_no_event_software :
  assert property (@(posedge clk) disable iff (rst)
      ((m_evt_down | m_evt_contain) & (software_first | ~cfg_link_enable)) == '0);
  a_contain_logged :
  assert property (@(posedge clk) disable iff (rst)
      (m_contained & cfg_link_enable & ~software_first & ~contains_logged & ~m_evt_contain) == '0);

  c_by_init :
  cover property (@(posedge clk) disable iff (rst) m_by_init != 0);
  c_by_timeout :
  cover property (@(posedge clk) disable iff (rst) m_by_timeout != 0);
  c_layer_down :
  cover property (@(posedge clk) disable iff (rst) m_evt_down != 0);
  c_software_first :
  cover property (@(posedge clk) disable iff (rst) software_first != 0);
  c_all_contained :
  cover property (@(posedge clk) disable iff (rst) m_contained == '1);

endmodule

bind kmr_top_contain kmr_top_contain_chk u_kmr_top_contain_chk (
    .clk(clk),
    .rst(rst),
    .sweep_done(sweep_done),
    .cfg_link_enable(cfg_link_enable),
    .s_timeout(s_timeout),
    .s_layer_up(s_layer_up),
    .s_layer_down(s_layer_down),
    .m_contain(m_contain),
    .m_slice_link_up(m_slice_link_up),
    .m_contained(m_contained),
    .m_by_init(m_by_init),
    .m_by_timeout(m_by_timeout),
    .m_evt_down(m_evt_down),
    .m_evt_contain(m_evt_contain)
);
