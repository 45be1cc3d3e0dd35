dv/checkers/kmr_crc32_pipe_chk.sv
dv/checkers/kmr_credit_rx_chk.sv
dv/checkers/kmr_credit_tx_chk.sv
dv/checkers/kmr_dbuf_chk.sv
dv/checkers/kmr_dbuf_copy_chk.sv
dv/checkers/kmr_dir_chk.sv
dv/checkers/kmr_dir_write_chk.sv
dv/checkers/kmr_engine_chk.sv
dv/checkers/kmr_fifo_chk.sv
dv/checkers/kmr_hazard_cam_chk.sv
dv/checkers/kmr_home_chk.sv
dv/checkers/kmr_home_table_chk.sv
dv/checkers/kmr_home_walk_chk.sv
dv/checkers/kmr_link_chk.sv
dv/checkers/kmr_link_ctrl_chk.sv
dv/checkers/kmr_link_datq_chk.sv
dv/checkers/kmr_link_deliver_chk.sv
dv/checkers/kmr_link_replay_chk.sv
dv/checkers/kmr_link_rx_chk.sv
dv/checkers/kmr_link_rxbuf_chk.sv
dv/checkers/kmr_link_rxq_chk.sv
dv/checkers/kmr_link_switch_chk.sv
dv/checkers/kmr_link_switch_merge_chk.sv
dv/checkers/kmr_link_switch_queue_chk.sv
dv/checkers/kmr_link_switch_vc_chk.sv
dv/checkers/kmr_link_tx_chk.sv
dv/checkers/kmr_link_txarb_chk.sv
dv/checkers/kmr_link_txq_chk.sv
dv/checkers/kmr_ltt_chk.sv
dv/checkers/kmr_mem_chk.sv
dv/checkers/kmr_mem_events_chk.sv
dv/checkers/kmr_mem_port_chk.sv
dv/checkers/kmr_skid_chk.sv
dv/checkers/kmr_port_chk.sv
dv/checkers/kmr_port_up_chk.sv
dv/checkers/kmr_port_datu_chk.sv
dv/checkers/kmr_port_down_chk.sv
dv/checkers/kmr_port_req_chk.sv
dv/checkers/kmr_port_rspu_chk.sv
dv/checkers/kmr_ram_1r1w_chk.sv
dv/checkers/kmr_ram_sp_chk.sv
dv/checkers/kmr_ras_chk.sv
dv/checkers/kmr_ras_log_chk.sv
dv/checkers/kmr_remote_chk.sv
dv/checkers/kmr_remote_tracker_chk.sv
dv/checkers/kmr_remote_wb_chk.sv
dv/checkers/kmr_rr_arb_chk.sv
dv/checkers/kmr_scrub_chk.sv
dv/checkers/kmr_set_array_chk.sv
dv/checkers/kmr_sf_lookup_chk.sv
dv/checkers/kmr_sf_lookup_walk_chk.sv
dv/checkers/kmr_sf_update_queue_chk.sv
dv/checkers/kmr_slice_chk.sv
dv/checkers/kmr_slice_in_chk.sv
dv/checkers/kmr_slice_out_chk.sv
dv/checkers/kmr_top_chk.sv
dv/checkers/kmr_top_contain_chk.sv
dv/checkers/kmr_top_events_chk.sv
dv/checkers/kmr_top_ras_merge_chk.sv
dv/sys/common/kmr_sys_array_bind.sv
