[tasks]
prove
no_stream_rule

[options]
mode prove
depth 3
no_stream_rule: expect fail

[engines]
smtbmc bitwuzla

[script]
# the row's mutant replaces this copy of kmr_remote_wb, and a row that is stale stops the proof
exec -expect-return 0 -- bash dv/bin/mutant apply m024 gate 2>&1
exec -expect-return 0 -- cp gate/rtl/remote/kmr_remote_wb.v rtl/remote/kmr_remote_wb.v
prove: read_slang -f rtl/kmr_remote.f kmr_m024_check.sv --top kmr_remote_wb
no_stream_rule: read_slang -DNO_STREAM_RULE -f rtl/kmr_remote.f kmr_m024_check.sv --top kmr_remote_wb
prep -top kmr_remote_wb
# the small arrays become flops, because write_smt2 takes a read of one that feeds its own write
# enable for a loop
memory_map t:$mem_v2 n:u_data.* %d

[files]
rtl
dv/bin/mutant dv/bin/mutant
dv/mutants/mutants.tsv dv/mutants/mutants.tsv
formal/mutants/kmr_m024_check.sv
