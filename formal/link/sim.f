-f rtl/kmr_link.f
dv/checkers/kmr_link_txq_chk.sv
dv/checkers/kmr_link_rxq_chk.sv
dv/checkers/kmr_link_datq_chk.sv
dv/checkers/kmr_link_deliver_chk.sv
formal/link/kmr_link_deliver.sv
formal/link/tb_kmr_link_deliver.sv
--top-module tb_kmr_link_deliver
