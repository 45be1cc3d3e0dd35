+incdir+rtl/include
-f rtl/macros.f
rtl/common/kmr_ram_sp.v
rtl/engine/kmr_dbuf_copy.v
rtl/engine/kmr_dbuf.v
