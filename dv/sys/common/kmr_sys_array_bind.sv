bind kmr_sf_lookup kmr_sys_sf_image u_sys_image (
    .clk(clk),
    .rst(rst),
    .slice_id(slice_id),
    .s_write_valid(write_valid),
    .s_write_ready(write_ready),
    .s_write_set(write_set),
    .s_write_data(write_data)
);

bind kmr_dir kmr_sys_dir_image u_sys_image (
    .clk(clk),
    .rst(rst),
    .socket_id(socket_id),
    .slice_id(slice_id),
    .s_update_valid(s_update_valid),
    .s_update_ready(s_update_ready),
    .s_update_set(s_update_set),
    .s_update_way(s_update_way),
    .s_update_entry(s_update_entry),
    .m_result_valid(m_result_valid),
    .m_result_set(m_result_set),
    .m_result_bcast(m_result_bcast)
);
