--hierarchical
dv/sys/common/kmr_sys_hier.vlt
dv/ref/kmr_ref_pkg.sv
dv/models/kmr_link_pkg.sv
dv/models/kmr_case_reader.sv
dv/models/kmr_cluster_model.sv
dv/models/kmr_axi_mem_model.sv
dv/models/kmr_apb_driver.sv
dv/models/kmr_phy_model.sv
dv/sys/common/kmr_sys_image_pkg.sv
dv/sys/common/kmr_sys_pkg.sv
dv/sys/common/kmr_sys_case_holder.sv
dv/sys/common/kmr_sys_link_monitor.sv
dv/sys/common/kmr_sys_array_image.sv
dv/sys/common/kmr_sys_bridge.sv
dv/sys/common/kmr_sys_socket.sv
dv/sys/common/kmr_sys_env.sv
dv/ref/kmr_ref.c
dv/models/kmr_phy_crc.c
dv/sys/common/kmr_sys_image.c
-LDFLAGS -lz
