+incdir+rtl/include
rtl/common/kmr_rr_arb.v
rtl/top/kmr_link_switch_buffer.v
rtl/top/kmr_link_switch_merge.v
rtl/top/kmr_link_switch_vc.v
rtl/top/kmr_link_switch.v
