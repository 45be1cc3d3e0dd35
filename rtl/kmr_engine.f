+incdir+rtl/include
-f rtl/macros.f
rtl/common/kmr_at_most_two.v
rtl/common/kmr_count_ones.v
rtl/common/kmr_ram_sp.v
rtl/common/kmr_ram_1r1w.v
rtl/common/kmr_secded_enc.v
rtl/common/kmr_secded_dec.v
rtl/common/kmr_rr_arb.v
rtl/common/kmr_or_merge.v
rtl/common/kmr_fifo.v
rtl/common/kmr_skid.v
rtl/sf/kmr_set_array_read.v
rtl/sf/kmr_set_array.v
rtl/engine/kmr_hazard_cam_match.v
rtl/engine/kmr_hazard_cam.v
rtl/engine/kmr_scrub.v
rtl/engine/kmr_sf_compare.v
rtl/engine/kmr_sf_update_queue.v
rtl/engine/kmr_sf_update.v
rtl/engine/kmr_sf_lookup_walk.v
rtl/engine/kmr_sf_lookup_record.v
rtl/engine/kmr_sf_lookup_issue.v
rtl/engine/kmr_sf_lookup.v
rtl/engine/kmr_dbuf_copy.v
rtl/engine/kmr_dbuf.v
rtl/engine/kmr_ltt_entry_round.v
rtl/engine/kmr_ltt_entry_finish.v
rtl/engine/kmr_ltt_entry_timeout.v
rtl/engine/kmr_ltt_entry.v
rtl/engine/kmr_ltt_busy.v
rtl/engine/kmr_ltt_select.v
rtl/engine/kmr_ltt_port.v
rtl/engine/kmr_ltt_stream.v
rtl/engine/kmr_ltt_event.v
rtl/engine/kmr_ltt_read.v
rtl/engine/kmr_ltt_contain.v
rtl/engine/kmr_ltt_decision.v
rtl/engine/kmr_ltt_rsp.v
rtl/engine/kmr_ltt_issue.v
rtl/engine/kmr_ltt_end.v
rtl/engine/kmr_ltt_streams.v
rtl/engine/kmr_ltt_unique.v
rtl/engine/kmr_engine_line.v
rtl/engine/kmr_engine_decide.v
rtl/engine/kmr_ltt.v
rtl/engine/kmr_engine_egress.v
rtl/engine/kmr_engine_ingress.v
rtl/engine/kmr_engine_upstream.v
rtl/engine/kmr_engine_update_queue.v
rtl/engine/kmr_engine_poison.v
rtl/engine/kmr_engine.v
