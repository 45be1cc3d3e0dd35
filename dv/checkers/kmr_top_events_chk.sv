`include "kmr_defs.vh"

module kmr_top_events_chk #(
    parameter int INFO_W   = 29,
    parameter int EVENTS_W = 6
) (
    input logic clk,
    input logic rst,
    input logic [`KMR_SLICES*`KMR_CLUSTERS*`KMR_SF_ERR_W-1:0] s_sf_ce,
    input logic [`KMR_SLICES*`KMR_CLUSTERS*`KMR_SF_ERR_W-1:0] s_sf_ue,
    input logic [`KMR_SLICES*`KMR_DIR_ERR_W-1:0] s_dir_ce,
    input logic [`KMR_SLICES*`KMR_DIR_ERR_W-1:0] s_dir_ue,
    input logic [`KMR_SLICES*`KMR_SLICE_ERR_W-1:0] s_slice_protocol,
    input logic [`KMR_SLICES-1:0] s_timeout,
    input logic [`KMR_SLICES-1:0] s_poison_lost,
    input logic [`KMR_CLUSTERS*`KMR_PORT_ERR_W-1:0] s_port_protocol,
    input logic [`KMR_SLICES-1:0] s_slice_poison_cluster,
    input logic [`KMR_SLICES*2-1:0] s_slice_poison_link,
    input logic [`KMR_LINKS-1:0] s_link_crc,
    input logic [`KMR_LINKS-1:0] s_link_replay,
    input logic [`KMR_LINKS-1:0] s_link_retrain,
    input logic [`KMR_LINKS-1:0] s_link_down,
    input logic [`KMR_LINKS-1:0] s_link_contain,
    input logic [`KMR_CLUSTERS*`KMR_CORES-1:0] s_contain_core_mask,
    input logic [EVENTS_W-1:0] s_mem_count,
    input logic [`KMR_LINE_W-1:0] s_mem_line,
    input logic [INFO_W-1:0] s_mem_info,
    input logic [EVENTS_W-1:0] s_poison_count,
    input logic [`KMR_LINE_W-1:0] s_poison_line,
    input logic [INFO_W-1:0] s_poison_info,
    input logic [`KMR_ERR_CLASSES*EVENTS_W-1:0] m_evt_count,
    input logic [`KMR_ERR_CLASSES*`KMR_LINE_W-1:0] m_evt_line,
    input logic [`KMR_ERR_CLASSES*INFO_W-1:0] m_evt_info
);

  localparam int CLASSES = `KMR_ERR_CLASSES;
  localparam int LINE_W = `KMR_LINE_W;
  localparam int INFO_SLICE = 0;
  localparam int INFO_CLUSTER = 2;
  localparam int INFO_CORE = 4;
  localparam int INFO_LINK = 7;
  localparam int INFO_SET = 14;
  localparam int INFO_DETAIL = 26;

  // cores contained since the last cycle
  logic [`KMR_CLUSTERS*`KMR_CORES-1:0] mask_last;
  logic [`KMR_CLUSTERS*`KMR_CORES-1:0] new_cores;

  assign new_cores = s_contain_core_mask & ~mask_last;

  always_ff @(posedge clk) begin
    if (rst) mask_last <= '0;
    else mask_last <= s_contain_core_mask;
  end

  function automatic int link_poison();
    int sum = 0;
    for (int slice = 0; slice < `KMR_SLICES; slice++) sum += int'(s_slice_poison_link[slice*2+:2]);
    return sum;
  endfunction

  // sum of the per-source counts of a vector
  function automatic int sum_of(input logic [`KMR_SLICES*`KMR_CLUSTERS*`KMR_SF_ERR_W-1:0] counts,
                                input int sources, input int width);
    int sum = 0;
    for (int source = 0; source < sources; source++)
      for (int bit_index = 0; bit_index < width; bit_index++)
        sum += int'(counts[source*width+bit_index]) << bit_index;
    return sum;
  endfunction

  function automatic int protocol_errors();
    int sum = sum_of(s_slice_protocol, `KMR_SLICES, `KMR_SLICE_ERR_W);
    for (int port = 0; port < `KMR_CLUSTERS; port++)
      sum += int'(s_port_protocol[port*`KMR_PORT_ERR_W+:`KMR_PORT_ERR_W]);
    return sum;
  endfunction

  function automatic int arrivals(input int class_number);
    case (4'(class_number))
      `KMR_ERR_SF_CE: return sum_of(s_sf_ce, `KMR_SLICES * `KMR_CLUSTERS, `KMR_SF_ERR_W);
      `KMR_ERR_SF_UE: return sum_of(s_sf_ue, `KMR_SLICES * `KMR_CLUSTERS, `KMR_SF_ERR_W);
      `KMR_ERR_DIR_CE: return sum_of(s_dir_ce, `KMR_SLICES, `KMR_DIR_ERR_W);
      `KMR_ERR_DIR_UE: return sum_of(s_dir_ue, `KMR_SLICES, `KMR_DIR_ERR_W);
      `KMR_ERR_LINK_REPLAY: return $countones({s_link_replay, s_link_crc});
      `KMR_ERR_LINK_RETRAIN: return $countones(s_link_retrain);
      `KMR_ERR_LINK_DOWN: return $countones(s_link_down);
      `KMR_ERR_PROTOCOL: return protocol_errors();
      `KMR_ERR_TIMEOUT: return $countones(s_timeout);
      `KMR_ERR_POISON:
      return $countones({s_poison_lost, s_slice_poison_cluster}) + link_poison()
          + int'(s_poison_count);
      `KMR_ERR_CONTAIN: return $countones({new_cores, s_link_contain});
      `KMR_ERR_MEM: return int'(s_mem_count);
      default: return 0;
    endcase
  endfunction

  // arrivals of the last two cycles, which the merges pass on two cycles later
  int arrived[2][CLASSES];
  int history;

  always_ff @(posedge clk) begin
    if (rst) history <= 0;
    else if (history < 2) history <= history + 1;
    for (int class_number = 0; class_number < CLASSES; class_number++) begin
      arrived[0][class_number] <= arrivals(class_number);
      arrived[1][class_number] <= arrived[0][class_number];
    end
  end

  function automatic int count_of(input int class_number,
                                  input logic [CLASSES*EVENTS_W-1:0] count);
    return int'(count[class_number*EVENTS_W+:EVENTS_W]);
  endfunction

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
        used = (INFO_W'(2'h3) << INFO_DETAIL) | (INFO_W'(2'h3) << INFO_LINK)
            | (INFO_W'(5'h1f) << INFO_CLUSTER);
        if (detail == 2'd1)
          return (info & ~used) == '0 && info[INFO_CLUSTER+:5] == 0
            && link < 2'(`KMR_LINKS) && line == 0;
        return (info & ~used) == '0 && detail == 2'd0 && link == 0 && line == 0;
      end
      `KMR_ERR_TIMEOUT: begin
        used = (INFO_W'(2'h3) << INFO_DETAIL) | (INFO_W'(2'h3) << INFO_LINK)
            | (INFO_W'(5'h1f) << INFO_CLUSTER) | (INFO_W'(2'h3) << INFO_SLICE);
        return (info & ~used) == '0 && detail <= 2'd2;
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
    if (class_number != `KMR_ERR_MEM) begin : g_merged
      a_every_event_counted :
      assert property (@(posedge clk) disable iff (rst)
          history == 2 |-> count_of(class_number, m_evt_count) == arrived[1][class_number]);
      a_fields :
      assert property (@(posedge clk) disable iff (rst) count_of(
          class_number, m_evt_count
      ) != 0 |-> info_fits(
          class_number, info_of(class_number, m_evt_info), line_of(class_number, m_evt_line)
      ));
    end
  end

  a_mem_passed :
  assert property (@(posedge clk) disable iff (rst)
      count_of(`KMR_ERR_MEM, m_evt_count) == int'(s_mem_count)
      && (s_mem_count == 0 || (line_of(
      `KMR_ERR_MEM, m_evt_line
  ) == s_mem_line && info_of(
      `KMR_ERR_MEM, m_evt_info
  ) == s_mem_info)));
  a_poison_first_from_memory :
  assert property (@(posedge clk) disable iff (rst)
      s_poison_count != 0 ##2 history == 2 |-> line_of(
      `KMR_ERR_POISON, m_evt_line
  ) == $past(
      s_poison_line, 2
  ) && info_of(
      `KMR_ERR_POISON, m_evt_info
  ) == $past(
      s_poison_info, 2
  ));

  c_sf_burst :
  cover property (@(posedge clk) disable iff (rst)
      sum_of(s_sf_ce, `KMR_SLICES * `KMR_CLUSTERS, `KMR_SF_ERR_W) > 1);
  c_sf_ways :
  cover property (@(posedge clk) disable iff (rst) s_sf_ce[`KMR_SF_ERR_W-1:1] != 0);
  c_backlog :
  cover property (@(posedge clk) disable iff (rst) count_of(`KMR_ERR_LINK_REPLAY, m_evt_count) > 1);
  c_core_contained :
  cover property (@(posedge clk) disable iff (rst) new_cores != 0);
  c_poison_sources :
  cover property (@(posedge clk) disable iff (rst) $countones(
      {s_poison_lost, s_slice_poison_link != 0, s_slice_poison_cluster, s_poison_count != 0}
  ) > 1);
  c_protocol_both :
  cover property (@(posedge clk) disable iff (rst) s_slice_protocol != 0 && s_port_protocol != 0);

  // one event of each class
  c_class_sf_ce :
  cover property (@(posedge clk) disable iff (rst) count_of(`KMR_ERR_SF_CE, m_evt_count) != 0);
  c_class_sf_ue :
  cover property (@(posedge clk) disable iff (rst) count_of(`KMR_ERR_SF_UE, m_evt_count) != 0);
  c_class_dir_ce :
  cover property (@(posedge clk) disable iff (rst) count_of(`KMR_ERR_DIR_CE, m_evt_count) != 0);
  c_class_dir_ue :
  cover property (@(posedge clk) disable iff (rst) count_of(`KMR_ERR_DIR_UE, m_evt_count) != 0);
  c_class_link_replay :
  cover property (@(posedge clk) disable iff (rst) count_of(`KMR_ERR_LINK_REPLAY, m_evt_count) != 0);
  c_class_link_retrain :
  cover property (@(posedge clk) disable iff (rst) count_of(`KMR_ERR_LINK_RETRAIN, m_evt_count) != 0);
  c_class_link_down :
  cover property (@(posedge clk) disable iff (rst) count_of(`KMR_ERR_LINK_DOWN, m_evt_count) != 0);
  c_class_protocol :
  cover property (@(posedge clk) disable iff (rst) count_of(`KMR_ERR_PROTOCOL, m_evt_count) != 0);
  c_class_timeout :
  cover property (@(posedge clk) disable iff (rst) count_of(`KMR_ERR_TIMEOUT, m_evt_count) != 0);
  c_class_mem :
  cover property (@(posedge clk) disable iff (rst) count_of(`KMR_ERR_MEM, m_evt_count) != 0);
  c_class_poison :
  cover property (@(posedge clk) disable iff (rst) count_of(`KMR_ERR_POISON, m_evt_count) != 0);
  c_class_contain :
  cover property (@(posedge clk) disable iff (rst) count_of(`KMR_ERR_CONTAIN, m_evt_count) != 0);

endmodule

bind kmr_top_events kmr_top_events_chk #(
    .INFO_W  (INFO_W),
    .EVENTS_W(EVENTS_W)
) u_kmr_top_events_chk (
    .clk(clk),
    .rst(rst),
    .s_sf_ce(s_sf_ce),
    .s_sf_ue(s_sf_ue),
    .s_dir_ce(s_dir_ce),
    .s_dir_ue(s_dir_ue),
    .s_slice_protocol(s_slice_protocol),
    .s_timeout(s_timeout),
    .s_poison_lost(s_poison_lost),
    .s_port_protocol(s_port_protocol),
    .s_slice_poison_cluster(s_slice_poison_cluster),
    .s_slice_poison_link(s_slice_poison_link),
    .s_link_crc(s_link_crc),
    .s_link_replay(s_link_replay),
    .s_link_retrain(s_link_retrain),
    .s_link_down(s_link_down),
    .s_link_contain(s_link_contain),
    .s_contain_core_mask(s_contain_core_mask),
    .s_mem_count(s_mem_count),
    .s_mem_line(s_mem_line),
    .s_mem_info(s_mem_info),
    .s_poison_count(s_poison_count),
    .s_poison_line(s_poison_line),
    .s_poison_info(s_poison_info),
    .m_evt_count(m_evt_count),
    .m_evt_line(m_evt_line),
    .m_evt_info(m_evt_info)
);
