`include "kmr_defs.vh"

module kmr_mem_port_chk (
    input logic clk,
    input logic rst,
    input logic [1:0] rd_slot_valid_reg,
    input logic [1:0] wr_slot_valid_reg,
    input logic [1:0] rd_grant,
    input logic [1:0] wr_grant,
    input logic [1:0] s_rd_valid,
    input logic [1:0] s_rd_ready,
    input logic [1:0] s_wr_valid,
    input logic [1:0] s_wr_ready,
    input logic ar_load,
    input logic wr_load,
    input logic aw_valid_reg,
    input logic w_valid_reg,
    input logic w_last_reg,
    input logic m_axi_awready,
    input logic m_axi_wready,
    input logic read_lookup,
    input logic write_lookup,
    input logic [`KMR_ENTRY_W:0] read_row,
    input logic [`KMR_ENTRY_W:0] write_row,
    input logic [`KMR_ENTRY_W:0] rd_load_row,
    input logic [`KMR_ENTRY_W:0] wr_load_row
);

  // stages
  a_last_within_line :
  assert property (@(posedge clk) disable iff (rst) w_last_reg |-> w_valid_reg);
  a_line_starts_whole :
  assert property (@(posedge clk) disable iff (rst) wr_load |=> aw_valid_reg && w_valid_reg && !w_last_reg);
  a_load_into_free_stages :
  assert property (@(posedge clk) disable iff (rst)
      wr_load |-> (!aw_valid_reg || m_axi_awready) && (!w_valid_reg || (m_axi_wready && w_last_reg)));
  a_one_load_per_port :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      rd_grant & {2{ar_load}}
  ) && $onehot0(
      wr_grant & {2{wr_load}}
  ));

  // slots
  a_take_into_empty_slot :
  assert property (@(posedge clk) disable iff (rst)
      ((s_rd_valid & s_rd_ready & rd_slot_valid_reg) == 0) && ((s_wr_valid & s_wr_ready & wr_slot_valid_reg) == 0));
  a_read_grant_from_full_slot :
  assert property (@(posedge clk) disable iff (rst) ar_load |-> (rd_grant & rd_slot_valid_reg) != 0);
  a_write_grant_from_full_slot :
  assert property (@(posedge clk) disable iff (rst) wr_load |-> (wr_grant & wr_slot_valid_reg) != 0);

  // round robin between the two slices, so a waiting slot sees at most one load of the other
  int read_passed [2];
  int write_passed[2];

  always @(posedge clk) begin
    for (int slot = 0; slot < 2; slot++) begin
      if (rst || !rd_slot_valid_reg[slot] || (ar_load && rd_grant[slot])) begin
        read_passed[slot] <= 0;
      end else if (ar_load) begin
        assert (read_passed[slot] < 1)
        else $error("kmr_mem_port_chk: read slot %0d passed over twice", slot);
        read_passed[slot] <= read_passed[slot] + 1;
      end
      if (rst || !wr_slot_valid_reg[slot] || (wr_load && wr_grant[slot])) begin
        write_passed[slot] <= 0;
      end else if (wr_load) begin
        assert (write_passed[slot] < 1)
        else $error("kmr_mem_port_chk: write slot %0d passed over twice", slot);
        write_passed[slot] <= write_passed[slot] + 1;
      end
    end
  end

  // a table row is never read in the cycle its new line is written
  a_read_table_no_collision :
  assert property (@(posedge clk) disable iff (rst) read_lookup && ar_load |-> read_row != rd_load_row);
  a_write_table_no_collision :
  assert property (@(posedge clk) disable iff (rst) write_lookup && wr_load |-> write_row != wr_load_row);

endmodule

bind kmr_mem_port kmr_mem_port_chk u_kmr_mem_port_chk (
    .clk(clk),
    .rst(rst),
    .rd_slot_valid_reg(rd_slot_valid_reg),
    .wr_slot_valid_reg(wr_slot_valid_reg),
    .rd_grant(rd_grant),
    .wr_grant(wr_grant),
    .s_rd_valid(s_rd_valid),
    .s_rd_ready(s_rd_ready),
    .s_wr_valid(s_wr_valid),
    .s_wr_ready(s_wr_ready),
    .ar_load(ar_load),
    .wr_load(wr_load),
    .aw_valid_reg(aw_valid_reg),
    .w_valid_reg(w_valid_reg),
    .w_last_reg(w_last_reg),
    .m_axi_awready(m_axi_awready),
    .m_axi_wready(m_axi_wready),
    .read_lookup(read_lookup),
    .write_lookup(write_lookup),
    .read_row(read_row),
    .write_row(write_row),
    .rd_load_row(rd_load_row),
    .wr_load_row(wr_load_row)
);
