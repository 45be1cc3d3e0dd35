+incdir+rtl/include
-f rtl/kmr_slice.f
rtl/common/kmr_credit_tx.v
rtl/common/kmr_credit_rx.v
rtl/common/kmr_crc32.v
rtl/common/kmr_crc32_pipe.v
rtl/port/kmr_port_req.v
rtl/port/kmr_port_rspu.v
rtl/port/kmr_port_datu.v
rtl/port/kmr_port_down.v
rtl/port/kmr_port.v
rtl/link/kmr_link_txq.v
rtl/link/kmr_link_txarb.v
rtl/link/kmr_link_replay.v
rtl/link/kmr_link_tx.v
rtl/link/kmr_link_rx.v
rtl/link/kmr_link_rxq.v
rtl/link/kmr_link_datq.v
rtl/link/kmr_link_rxbuf.v
rtl/link/kmr_link_ctrl.v
rtl/link/kmr_link.v
rtl/top/kmr_link_switch_merge.v
rtl/top/kmr_link_switch_queue.v
rtl/top/kmr_link_switch_vc.v
rtl/top/kmr_link_switch.v
rtl/mem/kmr_mem_events.v
rtl/mem/kmr_mem_port.v
rtl/mem/kmr_mem.v
rtl/ras/kmr_ras_log.v
rtl/ras/kmr_ras_perf.v
rtl/ras/kmr_ras.v
rtl/top/kmr_top_ras_merge.v
rtl/top/kmr_top_events.v
rtl/top/kmr_top_contain.v
rtl/top/kmr_top_slices.v
rtl/top/kmr_top_links.v
rtl/top/kmr_top.v
