+incdir+rtl/include
-f rtl/macros.f
rtl/common/kmr_ram_1r1w.v
rtl/common/kmr_fifo.v
rtl/common/kmr_skid.v
rtl/common/kmr_rr_arb.v
rtl/remote/kmr_remote_reqq.v
rtl/remote/kmr_remote_timeout.v
rtl/remote/kmr_remote_tracker.v
rtl/remote/kmr_remote_wb_job.v
rtl/remote/kmr_remote_wb.v
rtl/remote/kmr_remote.v
