module kmr_dbuf_copy_chk #(
    parameter int ENTRIES = 96,
    parameter int BANKS   = 4,
    parameter int STAGE   = 16
) (
    input logic clk,
    input logic rst,
    input logic [1:0] s_write_valid,
    input logic s_read_valid,
    input logic [$clog2(BANKS)-1:0] read_bank,
    input logic m_stage_ready,
    input logic [STAGE-1:0] stage_valid,
    input logic [STAGE*($clog2(ENTRIES)+1)-1:0] stage_address,
    input logic [STAGE-1:0] lowest_free,
    input logic [STAGE-1:0] highest_free,
    input logic [STAGE-1:0] drained
);

  localparam int ADDRESS_W = $clog2(ENTRIES) + 1;
  localparam int BANK_W = $clog2(BANKS);

  initial begin
    a_bank_split :
    assert (BANKS >= 2 && (1 << BANK_W) == BANKS && (2 * ENTRIES) % BANKS == 0
            && (2 * ENTRIES / BANKS) > (1 << (ADDRESS_W - BANK_W - 1)))
    else
      $error("kmr_dbuf_copy: BANKS must be a power of two that splits the entries into whole rows");
  end

  // staging never overflows
  a_ready_has_room :
  assert property (@(posedge clk) disable iff (rst) m_stage_ready |-> $countones(
      ~stage_valid
  ) >= 2);
  a_first_has_slot :
  assert property (@(posedge clk) disable iff (rst) s_write_valid[0] |-> lowest_free != '0);
  a_second_has_slot :
  assert property (@(posedge clk) disable iff (rst) s_write_valid[1] |-> highest_free != '0);
  a_first_slot_free :
  assert property (@(posedge clk) disable iff (rst) s_write_valid[0] |-> (lowest_free & stage_valid) == '0);
  a_second_slot_free :
  assert property (@(posedge clk) disable iff (rst) s_write_valid[1] |-> (highest_free & stage_valid) == '0);
  a_slots_distinct :
  assert property (@(posedge clk) disable iff (rst) (&s_write_valid) |-> lowest_free != highest_free);
  a_write_needs_ready :
  assert property (@(posedge clk) disable iff (rst) s_write_valid != '0 |-> m_stage_ready);

  genvar slot;
  genvar other;
  generate
    for (slot = 0; slot < STAGE; slot++) begin : g_slot
      // a drain never takes the bank of this cycle's read
      a_drain_not_read :
      assert property (@(posedge clk) disable iff (rst)
          drained[slot] |-> !(s_read_valid
              && stage_address[slot*ADDRESS_W+:BANK_W] == read_bank));

      for (other = slot + 1; other < STAGE; other++) begin : g_pair
        a_beat_staged_once :
        assert property (@(posedge clk) disable iff (rst)
            !(stage_valid[slot] && stage_valid[other]
              && stage_address[slot*ADDRESS_W+:ADDRESS_W] == stage_address[other*ADDRESS_W+:ADDRESS_W]));
      end
    end
  endgenerate

endmodule

bind kmr_dbuf_copy kmr_dbuf_copy_chk #(
    .ENTRIES(ENTRIES),
    .BANKS  (BANKS),
    .STAGE  (STAGE)
) u_kmr_dbuf_copy_chk (
    .clk(clk),
    .rst(rst),
    .s_write_valid(s_write_valid),
    .s_read_valid(s_read_valid),
    .read_bank(read_bank),
    .m_stage_ready(m_stage_ready),
    .stage_valid(stage_valid_reg),
    .stage_address(stage_addresses),
    .lowest_free(lowest_free_reg),
    .highest_free(highest_free_reg),
    .drained(drained)
);
