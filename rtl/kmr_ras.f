+incdir+rtl/include
rtl/ras/kmr_ras_log.v
rtl/ras/kmr_ras_perf.v
rtl/ras/kmr_ras.v
