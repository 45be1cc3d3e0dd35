`include "kmr_defs.vh"

module kmr_home_table_chk #(
    parameter int ENTRIES  = 64,
    parameter int RESERVED = 4
) (
    input logic clk,
    input logic rst,

    input logic insert_accept,
    input logic [ENTRIES-1:0] insert_one_hot,
    input logic s_victim_alloc,
    input logic m_reserved_free,
    input logic m_victim_present,
    input logic [ENTRIES-1:0] valid,
    input logic [ENTRIES-1:0] active,
    input logic [ENTRIES-1:0] open_write,
    input logic [ENTRIES-1:0] open_ack,
    input logic [ENTRIES-1:0] want_grant,
    input logic [ENTRIES-1:0] want_snoop,
    input logic [ENTRIES-1:0] want_read,
    input logic [ENTRIES*`KMR_LINE_W-1:0] line,
    input logic [ENTRIES*`KMR_LOP_W-1:0] op,
    input logic s_end_take,
    input logic [`KMR_ENTRY_W-1:0] s_end_index,
    input logic s_grant_take,
    input logic [`KMR_ENTRY_W-1:0] s_grant_index,
    input logic s_clean_alloc,
    input logic m_clean_busy,
    input logic [ENTRIES-1:0] cleaning_entry,
    input logic done_valid,
    input logic done_failed,
    input logic [`KMR_LINKS-1:0] link_down,
    input logic [`KMR_LINKS-1:0] m_contain_link,
    input logic m_timeout_valid,
    input logic [ENTRIES-1:0] grant_err,
    input logic [ENTRIES-1:0] want_end,
    input logic [ENTRIES-1:0] queued,
    input logic [ENTRIES-1:0] queue_head
);

  localparam int NORMAL = ENTRIES - RESERVED;
  localparam int LINE_W = `KMR_LINE_W;

  logic [ENTRIES-1:0] clash;
  logic [ENTRIES-1:0] waiting_work;
  logic [ENTRIES-1:0] head_clash;

  // another active entry on the same line
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      clash[i] = 1'b0;
      for (int j = 0; j < ENTRIES; j++) begin
        if (j != i && active[j] && line[j*LINE_W+:LINE_W] == line[i*LINE_W+:LINE_W])
          clash[i] = 1'b1;
      end
      waiting_work[i] = valid[i] && !active[i] && (want_grant[i] || want_snoop[i] || want_read[i]);
      head_clash[i] = 1'b0;
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (queue_head[i] && queue_head[j] &&
            `KMR_DIR_SET_OF(line[i*LINE_W+:LINE_W]) == `KMR_DIR_SET_OF(line[j*LINE_W+:LINE_W]))
          head_clash[i] = 1'b1;
      end
    end
  end

  // one head per way queue, and only requests wait in one
  a_one_queue_head :
  assert property (@(posedge clk) disable iff (rst) head_clash == '0);
  a_queued_normal :
  assert property (@(posedge clk) disable iff (rst)
      (queued & ~{{RESERVED{1'b0}}, {NORMAL{1'b1}}}) == '0);
  a_queued_valid :
  assert property (@(posedge clk) disable iff (rst) (queued & ~valid) == '0);
  c_queue :
  cover property (@(posedge clk) disable iff (rst) |(queued & ~queue_head));

  // one active transaction per line, and only the active one snoops, reads or grants
  a_one_active_per_line :
  assert property (@(posedge clk) disable iff (rst) (active & clash) == '0);
  a_chained_idle :
  assert property (@(posedge clk) disable iff (rst) waiting_work == '0);

  // requests never take a reserved entry, victims take only reserved ones
  a_insert_normal :
  assert property (@(posedge clk) disable iff (rst)
      insert_accept |-> (insert_one_hot & ~{{RESERVED{1'b0}}, {NORMAL{1'b1}}}) == '0);
  a_victim_has_room :
  assert property (@(posedge clk) disable iff (rst)
      s_victim_alloc |-> m_reserved_free && !m_victim_present);
  a_clean_has_room :
  assert property (@(posedge clk) disable iff (rst)
      s_clean_alloc |-> m_reserved_free && !m_clean_busy && !s_victim_alloc);

  // containment is asked only for live links, and an error grant never rides on a reserved entry
  a_contain_live :
  assert property (@(posedge clk) disable iff (rst) (m_contain_link & $past(link_down)) == '0);
  a_error_grant_normal :
  assert property (@(posedge clk) disable iff (rst)
      (grant_err & valid & ~{{RESERVED{1'b0}}, {NORMAL{1'b1}}}) == '0);

  c_timeout :
  cover property (@(posedge clk) disable iff (rst) m_timeout_valid);
  c_clean :
  cover property (@(posedge clk) disable iff (rst) s_clean_alloc);

  // the walk has one clean-up at a time, and a failed back-invalidation sends its waiter back
  a_one_clean :
  assert property (@(posedge clk) disable iff (rst) $onehot0(cleaning_entry));
  a_clean_reserved :
  assert property (@(posedge clk) disable iff (rst)
      (cleaning_entry & {{RESERVED{1'b0}}, {NORMAL{1'b1}}}) == '0);
  c_way_retry :
  cover property (@(posedge clk) disable iff (rst) done_valid && done_failed);
  c_error_grant :
  cover property (@(posedge clk) disable iff (rst) |(grant_err & want_end));

  genvar entry;
  generate
    for (entry = NORMAL; entry < ENTRIES; entry++) begin : g_reserved
      a_reserved_op :
      assert property (@(posedge clk) disable iff (rst)
          valid[entry] |-> op[entry*`KMR_LOP_W+:`KMR_LOP_W] == `KMR_LOP_SNP_INV);
    end
  endgenerate

  // a line stays blocked until its CompAck and write responses
  a_end_closed :
  assert property (@(posedge clk) disable iff (rst)
      s_end_take |-> !open_write[s_end_index] && !open_ack[s_end_index]);
  a_grant_active :
  assert property (@(posedge clk) disable iff (rst)
      s_grant_take |-> active[s_grant_index] && !clash[s_grant_index]);

endmodule

bind kmr_home_table kmr_home_table_chk #(
    .ENTRIES (ENTRIES),
    .RESERVED(RESERVED)
) u_kmr_home_table_chk (
    .clk(clk),
    .rst(rst),
    .insert_accept(insert_accept),
    .insert_one_hot(insert_one_hot),
    .s_victim_alloc(s_victim_alloc),
    .m_reserved_free(m_reserved_free),
    .m_victim_present(m_victim_present),
    .valid(m_valid),
    .active(m_active),
    .open_write(m_open_write),
    .open_ack(m_open_ack),
    .want_grant(m_want_grant),
    .want_snoop(m_want_snoop),
    .want_read(m_want_read),
    .line(m_line),
    .op(m_op),
    .s_end_take(s_end_take),
    .s_end_index(s_end_index),
    .s_grant_take(s_grant_take),
    .s_grant_index(s_grant_index),
    .s_clean_alloc(s_clean_alloc),
    .m_clean_busy(m_clean_busy),
    .cleaning_entry(cleaning_entry),
    .done_valid(done_valid),
    .done_failed(done_failed),
    .link_down(link_down),
    .m_contain_link(m_contain_link),
    .m_timeout_valid(m_timeout_valid),
    .grant_err(m_grant_err),
    .want_end(m_want_end),
    .queued(queued),
    .queue_head(queue_head)
);
