module kmr_set_array_chk #(
    parameter int WAYS   = 20,
    parameter int DATA_W = 37,
    parameter int SETS   = 2048,
    parameter int BANKS  = 8,
    parameter int STAGE  = 4
) (
    input logic clk,
    input logic rst,
    input logic init_done,

    input logic s_lookup_valid,
    input logic [$clog2(SETS)-1:0] s_lookup_set,
    input logic m_lookup_valid,
    input logic [WAYS*DATA_W-1:0] m_lookup_data,
    input logic [WAYS-1:0] m_lookup_corrected,
    input logic [WAYS-1:0] m_lookup_uncorrectable,

    input logic s_update_valid,
    input logic [$clog2(SETS)-1:0] s_update_set,
    input logic m_update_valid,
    input logic [WAYS*DATA_W-1:0] m_update_data,
    input logic [WAYS-1:0] m_update_corrected,
    input logic [WAYS-1:0] m_update_uncorrectable,

    input logic s_write_valid,
    input logic s_write_ready,
    input logic [$clog2(SETS)-1:0] s_write_set,
    input logic [WAYS*DATA_W-1:0] s_write_data,
    input logic s_write_inject,
    input logic [$clog2(WAYS)-1:0] s_write_inject_way,

    input logic intake_valid,
    input logic [STAGE-1:0] stage_valid,
    input logic [STAGE*$clog2(SETS)-1:0] stage_sets
);

  localparam int SET_W = $clog2(SETS);
  localparam int BANK_W = $clog2(BANKS);
  localparam int ROWS = SETS / BANKS;
  localparam int LATENCY = 3;

  wire write_accept = s_write_valid && s_write_ready;
  wire clean_accept = write_accept && !s_write_inject;
  wire lookup_go = s_lookup_valid && init_done;
  wire update_go = s_update_valid && init_done;

  initial begin
    a_check_width :
    assert (DATA_W >= 27 && DATA_W <= 57)
    else $error("kmr_set_array: seven check bits need 27 to 57 data bits, got %0d", DATA_W);
    a_bank_split :
    assert (BANKS >= 2 && (1 << BANK_W) == BANKS && (1 << SET_W) == SETS)
    else $error("kmr_set_array: SETS and BANKS must be powers of two");
  end

  // initialization
  a_sweep_length :
  assert property (@(posedge clk) disable iff (rst) $fell(
      rst
  ) |-> !init_done [* ROWS] ##1 init_done);
  a_init_stays :
  assert property (@(posedge clk) disable iff (rst) init_done |=> init_done);
  a_no_lookup_before_init :
  assert property (@(posedge clk) disable iff (rst) s_lookup_valid |-> init_done);
  a_no_update_before_init :
  assert property (@(posedge clk) disable iff (rst) s_update_valid |-> init_done);
  a_no_write_before_init :
  assert property (@(posedge clk) s_write_ready |-> init_done);
  a_no_write_in_reset :
  assert property (@(posedge clk) rst |-> !s_write_ready);

  // usage: the update read takes a bank that the lookup leaves free
  a_update_other_bank :
  assert property (@(posedge clk) disable iff (rst)
      s_lookup_valid && s_update_valid |-> s_lookup_set[BANK_W-1:0] != s_update_set[BANK_W-1:0]);

  // fixed latency
  a_lookup_latency :
  assert property (@(posedge clk) disable iff (rst) lookup_go |-> ##LATENCY m_lookup_valid);
  a_lookup_only_issued :
  assert property (@(posedge clk) disable iff (rst) m_lookup_valid |-> $past(lookup_go, LATENCY));
  a_update_latency :
  assert property (@(posedge clk) disable iff (rst) update_go |-> ##LATENCY m_update_valid);
  a_update_only_issued :
  assert property (@(posedge clk) disable iff (rst) m_update_valid |-> $past(update_go, LATENCY));

  // staging never overflows and holds a set at most once
  a_intake_has_slot :
  assert property (@(posedge clk) disable iff (rst) intake_valid |-> !(&stage_valid));

  genvar slot;
  genvar other;
  generate
    for (slot = 0; slot < STAGE; slot++) begin : g_unique
      for (other = slot + 1; other < STAGE; other++) begin : g_pair
        a_set_staged_once :
        assert property (@(posedge clk) disable iff (rst)
            !(stage_valid[slot] && stage_valid[other]
              && stage_sets[slot*SET_W+:SET_W] == stage_sets[other*SET_W+:SET_W]));
      end
    end
  endgenerate

  // a read returns the write accepted one or two cycles before it, with an injected error only in
  // the way that the write named
  a_lookup_after_injected_write :
  assert property (@(posedge clk) disable iff (rst)
      write_accept && s_write_inject ##1 (lookup_go && s_lookup_set == $past(s_write_set))
      |-> ##LATENCY((m_lookup_corrected | m_lookup_uncorrectable)
                    == WAYS'(1) << $past(s_write_inject_way, LATENCY + 1)));
  a_lookup_after_write :
  assert property (@(posedge clk) disable iff (rst)
      clean_accept ##1 (lookup_go && s_lookup_set == $past(
      s_write_set
  )) |-> ##LATENCY(m_lookup_data == $past(
      s_write_data, LATENCY + 1
  ) && m_lookup_corrected == '0 && m_lookup_uncorrectable == '0));
  a_update_after_write :
  assert property (@(posedge clk) disable iff (rst)
      clean_accept ##1 (update_go && s_update_set == $past(
      s_write_set
  )) |-> ##LATENCY(m_update_data == $past(
      s_write_data, LATENCY + 1
  ) && m_update_corrected == '0 && m_update_uncorrectable == '0));
  a_lookup_two_after_write :
  assert property (@(posedge clk) disable iff (rst)
      clean_accept ##1 !(write_accept && s_write_set == $past(
      s_write_set
  )) ##1 (lookup_go && s_lookup_set == $past(
      s_write_set, 2
  )) |-> ##LATENCY(m_lookup_data == $past(
      s_write_data, LATENCY + 2
  ) && m_lookup_corrected == '0 && m_lookup_uncorrectable == '0));

endmodule

bind kmr_set_array kmr_set_array_chk #(
    .WAYS  (WAYS),
    .DATA_W(DATA_W),
    .SETS  (SETS),
    .BANKS (BANKS),
    .STAGE (STAGE)
) u_kmr_set_array_chk (
    .clk(clk),
    .rst(rst),
    .init_done(m_init_done),
    .s_lookup_valid(s_lookup_valid),
    .s_lookup_set(s_lookup_set),
    .m_lookup_valid(m_lookup_valid),
    .m_lookup_data(m_lookup_data),
    .m_lookup_corrected(m_lookup_corrected),
    .m_lookup_uncorrectable(m_lookup_uncorrectable),
    .s_update_valid(s_update_valid),
    .s_update_set(s_update_set),
    .m_update_valid(m_update_valid),
    .m_update_data(m_update_data),
    .m_update_corrected(m_update_corrected),
    .m_update_uncorrectable(m_update_uncorrectable),
    .s_write_valid(s_write_valid),
    .s_write_ready(s_write_ready),
    .s_write_set(s_write_set),
    .s_write_data(s_write_data),
    .s_write_inject(s_write_inject),
    .s_write_inject_way(s_write_inject_way),
    .intake_valid(intake_valid_reg),
    .stage_valid(stage_valid_reg),
    .stage_sets(stage_sets)
);
