+incdir+rtl/include
-f rtl/macros.f
rtl/common/kmr_rr_arb.v
rtl/common/kmr_fifo.v
rtl/common/kmr_ram_1r1w.v
rtl/common/kmr_skid.v
rtl/top/kmr_link_switch_merge.v
rtl/top/kmr_link_switch_queue.v
rtl/top/kmr_link_switch_vc.v
rtl/top/kmr_link_switch.v
