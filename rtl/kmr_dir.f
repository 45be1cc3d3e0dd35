+incdir+rtl/include
-f rtl/macros.f
rtl/common/kmr_at_most_two.v
rtl/common/kmr_count_ones.v
rtl/common/kmr_ram_sp.v
rtl/common/kmr_secded_enc.v
rtl/common/kmr_secded_dec.v
rtl/dir/kmr_dir_write.v
rtl/dir/kmr_dir_result.v
rtl/dir/kmr_dir_resolve.v
rtl/dir/kmr_dir.v
