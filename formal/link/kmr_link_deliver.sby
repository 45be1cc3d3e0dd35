[tasks]
bmc
reach

[options]
mode bmc
bmc: depth 34
reach: depth 34
reach: expect fail

[engines]
abc bmc3

[script]
read_verilog -DFORMAL -sv fakeregfile_128x64.v fakeregfile_64x64.v fakeregfile_32x46.v
read_verilog -DFORMAL -sv kmr_crc32.v kmr_crc32_pipe.v kmr_ram_1r1w.v
read_verilog -DFORMAL -sv kmr_link_txq.v kmr_link_txarb.v kmr_link_replay.v kmr_link_tx.v
read_verilog -DFORMAL -sv kmr_link_rx.v kmr_link_rxq.v kmr_link_datq.v kmr_link_rxbuf.v
bmc: read_verilog -DFORMAL -sv kmr_link_deliver.sv
reach: read_verilog -DFORMAL -DREACH -sv kmr_link_deliver.sv
prep -top kmr_link_deliver

[files]
rtl/include/kmr_defs.vh
rtl/include/kmr_ram_macros.vh
rtl/macros/fakeregfile_128x64.v
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeregfile_32x46.v
formal/link/stub/kmr_crc32.v
formal/link/stub/kmr_crc32_pipe.v
rtl/common/kmr_ram_1r1w.v
rtl/link/kmr_link_txq.v
rtl/link/kmr_link_txarb.v
rtl/link/kmr_link_replay.v
rtl/link/kmr_link_tx.v
rtl/link/kmr_link_rx.v
rtl/link/kmr_link_rxq.v
rtl/link/kmr_link_datq.v
rtl/link/kmr_link_rxbuf.v
formal/link/kmr_link_deliver.sv
