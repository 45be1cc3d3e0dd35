+incdir+rtl/include
-f rtl/macros.f
rtl/common/kmr_fifo.v
rtl/common/kmr_rr_arb.v
rtl/common/kmr_ram_1r1w.v
rtl/mem/kmr_mem_events.v
rtl/mem/kmr_mem_port.v
rtl/mem/kmr_mem.v
