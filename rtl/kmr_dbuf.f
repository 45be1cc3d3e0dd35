+incdir+rtl/include
-f rtl/macros.f
rtl/common/kmr_ram_sp.v
rtl/common/kmr_ram_1r1w.v
rtl/engine/kmr_dbuf_copy.v
rtl/engine/kmr_dbuf.v
