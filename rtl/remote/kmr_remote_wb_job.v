`include "kmr_defs.vh"

module kmr_remote_wb_job (
    input clk,
    input rst,
    input [`KMR_SLICE_W-1:0] slice_id,

    // a snoop answer or a WriteBack entry starts a job
    input s_snoop_load,
    input [$clog2(`KMR_WB_ENTRIES)-1:0] s_snoop_entry,
    input [`KMR_LINK_W-1:0] s_snoop_link,
    input [`KMR_TAG_W-1:0] s_snoop_tag,
    input [`KMR_TAG_W-1:0] s_snoop_src_tag,
    input s_launch_load,
    input [$clog2(`KMR_WB_ENTRIES)-1:0] s_launch_entry,
    input [`KMR_LINK_W-1:0] s_launch_link,
    input [`KMR_TAG_W-1:0] s_launch_tag,
    input s_launch_cancelled,

    // one beat read per cycle while the output side has room
    input s_room,
    output m_issue,
    output m_issue_last,
    output m_free,
    output [$clog2(`KMR_WB_ENTRIES)-1:0] m_entry,
    output m_beat,
    output [`KMR_LINK_W-1:0] m_link,
    output [`KMR_LDAT_HDR_W-1:0] m_hdr,
    output m_single,
    output m_writeback
);

  localparam INDEX_W = $clog2(`KMR_WB_ENTRIES);
  localparam ENTRY_W = `KMR_ENTRY_W;
  localparam LINK_W = `KMR_LINK_W;
  localparam HDR_W = `KMR_LDAT_HDR_W;

  reg job_valid_reg;
  reg job_valid_next;
  reg [INDEX_W-1:0] job_entry_reg;
  reg [INDEX_W-1:0] job_entry_next;
  reg [LINK_W-1:0] job_link_reg;
  reg [LINK_W-1:0] job_link_next;
  reg [HDR_W-1:0] job_hdr_reg;
  reg [HDR_W-1:0] job_hdr_next;
  reg job_beat_reg;
  reg job_beat_next;
  reg job_single_reg;
  reg job_single_next;
  reg job_writeback_reg;
  reg job_writeback_next;

  wire issue;
  wire issue_last;

  assign issue = job_valid_reg & s_room;
  assign issue_last = issue & (job_single_reg | job_beat_reg);

  always @* begin
    job_valid_next = job_valid_reg & ~issue_last;
    job_entry_next = job_entry_reg;
    job_link_next = job_link_reg;
    job_hdr_next = job_hdr_reg;
    job_beat_next = job_beat_reg | issue;
    job_single_next = job_single_reg;
    job_writeback_next = job_writeback_reg;

    if (s_snoop_load) begin
      job_valid_next = 1'b1;
      job_entry_next = s_snoop_entry;
      job_link_next = s_snoop_link;
      job_hdr_next = {HDR_W{1'b0}};
      job_hdr_next[`KMR_LDAT_TAG] = s_snoop_tag;
      job_hdr_next[`KMR_LDAT_SRC_TAG] = s_snoop_src_tag;
      job_hdr_next[`KMR_LDAT_OP] = `KMR_LOP_SNP_RESP_DATA;
      job_hdr_next[`KMR_LDAT_STATE] = `KMR_LST_I;
      job_beat_next = 1'b0;
      job_single_next = 1'b0;
      job_writeback_next = 1'b0;
    end else if (s_launch_load) begin
      job_valid_next = 1'b1;
      job_entry_next = s_launch_entry;
      job_link_next = s_launch_link;
      job_hdr_next = {HDR_W{1'b0}};
      job_hdr_next[`KMR_LDAT_TAG] = s_launch_tag;
      job_hdr_next[`KMR_LDAT_SRC_TAG] = {slice_id, {(ENTRY_W - INDEX_W) {1'b0}}, s_launch_entry};
      job_hdr_next[`KMR_LDAT_OP] = `KMR_LOP_WB_DATA;
      job_hdr_next[`KMR_LDAT_CANCEL] = s_launch_cancelled;
      job_beat_next = 1'b0;
      job_single_next = s_launch_cancelled;
      job_writeback_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      job_valid_reg <= 1'b0;
      job_beat_reg <= 1'b0;
      job_single_reg <= 1'b0;
      job_writeback_reg <= 1'b0;
    end else begin
      job_valid_reg <= job_valid_next;
      job_beat_reg <= job_beat_next;
      job_single_reg <= job_single_next;
      job_writeback_reg <= job_writeback_next;
    end
    job_entry_reg <= job_entry_next;
    job_link_reg  <= job_link_next;
    job_hdr_reg   <= job_hdr_next;
  end

  // each read carries its header with the beat number
  reg [HDR_W-1:0] issue_hdr;

  always @* begin
    issue_hdr = job_hdr_reg;
    issue_hdr[`KMR_LDAT_BEAT] = job_beat_reg;
  end

  assign m_issue = issue;
  assign m_issue_last = issue_last;
  assign m_free = ~job_valid_reg | issue_last;
  assign m_entry = job_entry_reg;
  assign m_beat = job_beat_reg;
  assign m_link = job_link_reg;
  assign m_hdr = issue_hdr;
  assign m_single = job_single_reg;
  assign m_writeback = job_writeback_reg;

endmodule
