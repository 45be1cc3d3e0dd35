+incdir+rtl/include
rtl/common/kmr_at_most_two.v
rtl/common/kmr_rr_arb.v
rtl/engine/kmr_sf_update_queue.v
rtl/engine/kmr_sf_update.v
