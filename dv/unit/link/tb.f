-f rtl/kmr_link.f
dv/checkers/kmr_link_chk.sv
dv/checkers/kmr_link_ctrl_chk.sv
dv/checkers/kmr_link_replay_chk.sv
dv/checkers/kmr_link_rx_chk.sv
dv/checkers/kmr_link_rxbuf_chk.sv
dv/checkers/kmr_link_tx_chk.sv
dv/checkers/kmr_link_txarb_chk.sv
dv/checkers/kmr_crc32_pipe_chk.sv
dv/checkers/kmr_link_txq_chk.sv
dv/checkers/kmr_link_rxq_chk.sv
dv/checkers/kmr_link_datq_chk.sv
dv/checkers/kmr_ram_1r1w_chk.sv
dv/models/kmr_link_pkg.sv
dv/models/kmr_phy_model.sv
dv/unit/link/tb_link_pkg.sv
dv/unit/link/tb_link.sv
dv/models/kmr_phy_crc.c
--top-module tb_link
-LDFLAGS -lz
