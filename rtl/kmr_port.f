+incdir+rtl/include
-f rtl/macros.f
rtl/common/kmr_fifo.v
rtl/common/kmr_credit_tx.v
rtl/common/kmr_credit_rx.v
rtl/common/kmr_rr_arb.v
rtl/common/kmr_skid.v
rtl/common/kmr_ram_1r1w.v
rtl/port/kmr_port_req.v
rtl/port/kmr_port_rspu.v
rtl/port/kmr_port_datu.v
rtl/port/kmr_port_down.v
rtl/port/kmr_port.v
