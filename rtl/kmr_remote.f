+incdir+rtl/include
-f rtl/macros.f
rtl/common/kmr_ram_sp.v
rtl/common/kmr_fifo.v
rtl/common/kmr_rr_arb.v
rtl/engine/kmr_dbuf_copy.v
rtl/engine/kmr_dbuf.v
rtl/remote/kmr_remote_reqq.v
rtl/remote/kmr_remote_tracker.v
rtl/remote/kmr_remote_wb.v
rtl/remote/kmr_remote.v
