+incdir+rtl/include
-f rtl/macros.f
rtl/common/kmr_crc32.v
rtl/common/kmr_crc32_pipe.v
rtl/common/kmr_ram_1r1w.v
rtl/link/kmr_link_txq.v
rtl/link/kmr_link_txarb.v
rtl/link/kmr_link_replay.v
rtl/link/kmr_link_tx.v
rtl/link/kmr_link_rx.v
rtl/link/kmr_link_rxq.v
rtl/link/kmr_link_datq.v
rtl/link/kmr_link_rxbuf.v
rtl/link/kmr_link_ctrl.v
rtl/link/kmr_link.v
