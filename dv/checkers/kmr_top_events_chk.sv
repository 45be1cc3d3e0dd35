`include "kmr_defs.vh"

module kmr_top_events_chk #(
    parameter int INFO_W = 29
) (
    input logic clk,
    input logic rst,
    input logic [`KMR_SLICES*`KMR_CLUSTERS-1:0] s_sf_ce,
    input logic [`KMR_SLICES*`KMR_CLUSTERS-1:0] s_sf_ue,
    input logic [`KMR_SLICES-1:0] s_dir_ce,
    input logic [`KMR_SLICES-1:0] s_dir_ue,
    input logic [`KMR_SLICES-1:0] s_slice_protocol,
    input logic [`KMR_CLUSTERS-1:0] s_port_protocol,
    input logic [`KMR_LINKS-1:0] s_link_crc,
    input logic [`KMR_LINKS-1:0] s_link_replay,
    input logic [`KMR_LINKS-1:0] s_link_retrain,
    input logic [`KMR_LINKS-1:0] s_link_down,
    input logic [`KMR_LINKS-1:0] s_link_contain,
    input logic s_mem_valid,
    input logic [`KMR_LINE_W-1:0] s_mem_line,
    input logic [INFO_W-1:0] s_mem_info,
    input logic s_poison_valid,
    input logic [`KMR_LINE_W-1:0] s_poison_line,
    input logic [INFO_W-1:0] s_poison_info,
    input logic [`KMR_ERR_CLASSES-1:0] m_evt_valid,
    input logic [`KMR_ERR_CLASSES*`KMR_LINE_W-1:0] m_evt_line,
    input logic [`KMR_ERR_CLASSES*INFO_W-1:0] m_evt_info
);

  localparam int CLASSES = `KMR_ERR_CLASSES;
  localparam int LINE_W = `KMR_LINE_W;
  localparam int INFO_SLICE = 0;
  localparam int INFO_CLUSTER = 2;
  localparam int INFO_LINK = 7;
  localparam int INFO_SET = 14;
  localparam int INFO_DETAIL = 26;

  // events of each class not yet passed on
  longint waiting[CLASSES];

  function automatic int arrivals(input int class_number, input logic [15:0] sf_ce,
                                  input logic [15:0] sf_ue, input logic [3:0] dir_ce,
                                  input logic [3:0] dir_ue, input logic [7:0] protocol,
                                  input logic [5:0] replay, input logic [2:0] retrain,
                                  input logic [2:0] down, input logic [2:0] contain);
    case (4'(class_number))
      `KMR_ERR_SF_CE: return $countones(sf_ce);
      `KMR_ERR_SF_UE: return $countones(sf_ue);
      `KMR_ERR_DIR_CE: return $countones(dir_ce);
      `KMR_ERR_DIR_UE: return $countones(dir_ue);
      `KMR_ERR_LINK_REPLAY: return $countones(replay);
      `KMR_ERR_LINK_RETRAIN: return $countones(retrain);
      `KMR_ERR_LINK_DOWN: return $countones(down);
      `KMR_ERR_PROTOCOL: return $countones(protocol);
      `KMR_ERR_CONTAIN: return $countones(contain);
      default: return 0;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    for (int class_number = 0; class_number < CLASSES; class_number++) begin
      if (rst) begin
        waiting[class_number] <= 0;
      end else begin
        waiting[class_number] <= waiting[class_number] + arrivals(
            class_number,
            s_sf_ce,
            s_sf_ue,
            s_dir_ce,
            s_dir_ue,
            {s_slice_protocol, s_port_protocol},
            {s_link_replay, s_link_crc},
            s_link_retrain,
            s_link_down,
            s_link_contain
        ) - longint'(m_evt_valid[class_number]);
      end
    end
  end

  function automatic logic [INFO_W-1:0] info_of(input int class_number,
                                                input logic [CLASSES*INFO_W-1:0] info);
    return info[class_number*INFO_W+:INFO_W];
  endfunction

  function automatic logic [LINE_W-1:0] line_of(input int class_number,
                                                input logic [CLASSES*LINE_W-1:0] line);
    return line[class_number*LINE_W+:LINE_W];
  endfunction

  // fields a class leaves zero, and fields that must be in range
  function automatic logic info_fits(input int class_number, input logic [INFO_W-1:0] info,
                                     input logic [LINE_W-1:0] line);
    logic [INFO_W-1:0] used;
    logic [11:0] set = info[INFO_SET+:12];
    logic [1:0] link = info[INFO_LINK+:2];
    logic [1:0] detail = info[INFO_DETAIL+:2];
    case (4'(class_number))
      `KMR_ERR_SF_CE, `KMR_ERR_SF_UE: begin
        used = (INFO_W'(12'hfff) << INFO_SET) | (INFO_W'(4'hf) << INFO_SLICE);
        return (info & ~used) == '0 && set < 12'(`KMR_SF_SLICE_SETS) && line == 0;
      end
      `KMR_ERR_DIR_CE, `KMR_ERR_DIR_UE: begin
        used = (INFO_W'(12'hfff) << INFO_SET) | (INFO_W'(2'h3) << INFO_SLICE);
        return (info & ~used) == '0 && set == 12'(`KMR_DIR_SET_OF(line));
      end
      `KMR_ERR_LINK_REPLAY: begin
        used = (INFO_W'(2'h3) << INFO_DETAIL) | (INFO_W'(2'h3) << INFO_LINK);
        return (info & ~used) == '0 && link < 2'(`KMR_LINKS) && detail <= 2'd1 && line == 0;
      end
      `KMR_ERR_LINK_RETRAIN, `KMR_ERR_LINK_DOWN: begin
        used = INFO_W'(2'h3) << INFO_LINK;
        return (info & ~used) == '0 && link < 2'(`KMR_LINKS) && line == 0;
      end
      `KMR_ERR_CONTAIN: begin
        used = (INFO_W'(2'h3) << INFO_DETAIL) | (INFO_W'(2'h3) << INFO_LINK);
        return (info & ~used) == '0 && link < 2'(`KMR_LINKS) && detail == 2'd1 && line == 0;
      end
      `KMR_ERR_PROTOCOL: begin
        used = INFO_W'(4'hf) << INFO_SLICE;
        return (info & ~used) == '0 && line == 0;
      end
      default: return 1'b1;
    endcase
  endfunction

  // every event passed on once and none invented
  for (genvar class_number = 0; class_number < CLASSES; class_number++) begin : g_class
    if (class_number != `KMR_ERR_MEM && class_number != `KMR_ERR_POISON) begin : g_merged
      a_exactly_once :
      assert property (@(posedge clk) disable iff (rst)
          waiting[class_number] >= 0 && m_evt_valid[class_number] == (waiting[class_number] != 0));
      a_fields :
      assert property (@(posedge clk) disable iff (rst) m_evt_valid[class_number] |-> info_fits(
          class_number, info_of(class_number, m_evt_info), line_of(class_number, m_evt_line)
      ));
    end
  end

  a_no_timeout_source :
  assert property (@(posedge clk) disable iff (rst) !m_evt_valid[`KMR_ERR_TIMEOUT]);
  a_mem_passed :
  assert property (@(posedge clk) disable iff (rst)
      m_evt_valid[`KMR_ERR_MEM] == s_mem_valid
      && (!s_mem_valid || (line_of(
      `KMR_ERR_MEM, m_evt_line
  ) == s_mem_line && info_of(
      `KMR_ERR_MEM, m_evt_info
  ) == s_mem_info)));
  a_poison_passed :
  assert property (@(posedge clk) disable iff (rst)
      m_evt_valid[`KMR_ERR_POISON] == s_poison_valid
      && (!s_poison_valid || (line_of(
      `KMR_ERR_POISON, m_evt_line
  ) == s_poison_line && info_of(
      `KMR_ERR_POISON, m_evt_info
  ) == s_poison_info)));

  c_sf_burst :
  cover property (@(posedge clk) disable iff (rst) $countones(s_sf_ce) > 1);
  c_backlog :
  cover property (@(posedge clk) disable iff (rst) waiting[`KMR_ERR_LINK_REPLAY] > 1);
  c_protocol_both :
  cover property (@(posedge clk) disable iff (rst) s_slice_protocol != 0 && s_port_protocol != 0);

endmodule

bind kmr_top_events kmr_top_events_chk #(
    .INFO_W(INFO_W)
) u_kmr_top_events_chk (
    .clk(clk),
    .rst(rst),
    .s_sf_ce(s_sf_ce),
    .s_sf_ue(s_sf_ue),
    .s_dir_ce(s_dir_ce),
    .s_dir_ue(s_dir_ue),
    .s_slice_protocol(s_slice_protocol),
    .s_port_protocol(s_port_protocol),
    .s_link_crc(s_link_crc),
    .s_link_replay(s_link_replay),
    .s_link_retrain(s_link_retrain),
    .s_link_down(s_link_down),
    .s_link_contain(s_link_contain),
    .s_mem_valid(s_mem_valid),
    .s_mem_line(s_mem_line),
    .s_mem_info(s_mem_info),
    .s_poison_valid(s_poison_valid),
    .s_poison_line(s_poison_line),
    .s_poison_info(s_poison_info),
    .m_evt_valid(m_evt_valid),
    .m_evt_line(m_evt_line),
    .m_evt_info(m_evt_info)
);
