`include "kmr_defs.vh"

module kmr_ras_chk (
    input logic clk,
    input logic rst,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic [`KMR_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [`KMR_APB_DATA_W-1:0] s_apb_pwdata,
    input logic s_apb_pready,
    input logic [`KMR_APB_DATA_W-1:0] s_apb_prdata,
    input logic s_apb_pslverr,
    input logic irq,
    input logic [`KMR_ERR_CLASSES-1:0] irq_status_reg,
    input logic [`KMR_ERR_CLASSES-1:0] irq_enable_reg,
    input logic [`KMR_ERR_CLASSES-1:0] evt_any_reg,
    input logic write_ok,
    input logic [23:0] cfg_timeout_core,
    input logic [23:0] cfg_timeout_snoop,
    input logic [23:0] cfg_timeout_req,
    input logic [15:0] cfg_replay_timeout,
    input logic [15:0] cfg_retrain_timeout,
    input logic [15:0] cfg_hold,
    input logic [`KMR_LINKS-1:0] cfg_link_enable,
    input logic cfg_inject_target,
    input logic [5:0] cfg_inject_bit,
    input logic cfg_inject_arm,
    input logic inject_done
);

  function automatic longint hold_needed(logic [15:0] replay, logic [15:0] retrain);
    longint replay_cycles = replay == 0 ? 1024 : replay;
    longint retrain_cycles = retrain == 0 ? 4096 : retrain;
    return 18 * replay_cycles + 2 * retrain_cycles + 4096;
  endfunction

  // APB, as the slave sees it
  a_no_ready_in_reset :
  assert property (@(posedge clk) rst |-> !s_apb_pready && !s_apb_pslverr && !irq);
  a_no_wait_states :
  assert property (@(posedge clk) !rst |-> s_apb_pready);
  a_error_only_in_access :
  assert property (@(posedge clk) !(s_apb_psel && s_apb_penable) |-> !s_apb_pslverr && s_apb_prdata == 0);

  // the master opens every access with a setup phase and holds the transfer through it
  a_setup_before_access :
  assert property (@(posedge clk) s_apb_psel && s_apb_penable |-> $past(s_apb_psel));
  a_transfer_held :
  assert property (@(posedge clk) s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable
      && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ));
  a_access_held_while_waiting :
  assert property (@(posedge clk) s_apb_psel && s_apb_penable && !s_apb_pready |=> s_apb_psel
      && s_apb_penable && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwdata
  ));

  // no write lands in reset or with an error
  a_write_only_in_access :
  assert property (@(posedge clk) write_ok |-> !rst && s_apb_psel && s_apb_penable && s_apb_pwrite
      && !s_apb_pslverr);

  // interrupt
  a_irq_level :
  assert property (@(posedge clk) disable iff (rst) irq == ((irq_status_reg & irq_enable_reg) != 0));
  a_logged_class_raises_status :
  assert property (@(posedge clk) disable iff (rst) evt_any_reg != 0 |=> (irq_status_reg & $past(
      evt_any_reg
  )) == $past(
      evt_any_reg
  ));

  // the configuration never leaves the nesting and hold rules
  a_timeouts_nested :
  assert property (@(posedge clk) disable iff (rst) cfg_timeout_core >= 4000
      && cfg_timeout_snoop >= cfg_timeout_core + 4000 && cfg_timeout_req >= cfg_timeout_snoop + 4000);
  a_hold_covers_link :
  assert property (@(posedge clk) disable iff (rst) cfg_hold != 0
      && longint'(cfg_hold) * 4096 >= hold_needed(
      cfg_replay_timeout, cfg_retrain_timeout
  ));
  a_link_enable_only_clears :
  assert property (@(posedge clk) disable iff (rst) $past(
      !rst
  ) |-> (cfg_link_enable & ~$past(
      cfg_link_enable
  )) == 0);
  a_arm_falls_after_done :
  assert property (@(posedge clk) disable iff (rst) inject_done |=> !cfg_inject_arm);
  a_inject_bit_in_entry :
  assert property (@(posedge clk) disable iff (rst)
      cfg_inject_bit < (cfg_inject_target ? `KMR_DIR_ENTRY_W : `KMR_SF_ENTRY_W));

endmodule

bind kmr_ras kmr_ras_chk u_kmr_ras_chk (
    .clk(clk),
    .rst(rst),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_pready(s_apb_pready),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pslverr(s_apb_pslverr),
    .irq(irq),
    .irq_status_reg(irq_status_reg),
    .irq_enable_reg(irq_enable_reg),
    .evt_any_reg(evt_any_reg),
    .write_ok(write_ok),
    .cfg_timeout_core(cfg_timeout_core),
    .cfg_timeout_snoop(cfg_timeout_snoop),
    .cfg_timeout_req(cfg_timeout_req),
    .cfg_replay_timeout(cfg_replay_timeout),
    .cfg_retrain_timeout(cfg_retrain_timeout),
    .cfg_hold(cfg_hold),
    .cfg_link_enable(cfg_link_enable),
    .cfg_inject_target(cfg_inject_target),
    .cfg_inject_bit(cfg_inject_bit),
    .cfg_inject_arm(cfg_inject_arm),
    .inject_done(inject_done)
);
