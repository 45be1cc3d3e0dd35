+incdir+rtl/include
-f rtl/macros.f
rtl/common/kmr_at_most_two.v
rtl/common/kmr_count_ones.v
rtl/common/kmr_ram_sp.v
rtl/common/kmr_ram_1r1w.v
rtl/common/kmr_secded_enc.v
rtl/common/kmr_secded_dec.v
rtl/common/kmr_fifo.v
rtl/common/kmr_rr_arb.v
rtl/common/kmr_or_merge.v
rtl/dir/kmr_dir_write.v
rtl/dir/kmr_dir_result.v
rtl/dir/kmr_dir_resolve.v
rtl/dir/kmr_dir.v
rtl/engine/kmr_dbuf_copy.v
rtl/engine/kmr_dbuf.v
rtl/home/kmr_home_decide.v
rtl/home/kmr_home_entry.v
rtl/home/kmr_home_table.v
rtl/home/kmr_home_issue.v
rtl/home/kmr_home_data.v
rtl/home/kmr_home_walk.v
rtl/home/kmr_home_ingress.v
rtl/home/kmr_home.v
