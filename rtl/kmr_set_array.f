+incdir+rtl/include
-f rtl/macros.f
rtl/common/kmr_ram_sp.v
rtl/common/kmr_rr_arb.v
rtl/common/kmr_secded_enc.v
rtl/common/kmr_secded_dec.v
rtl/sf/kmr_set_array_read.v
rtl/sf/kmr_set_array.v
