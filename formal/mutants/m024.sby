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
prove: read_slang -f rtl/kmr_remote.f kmr_m024_check.sv --top kmr_remote_wb
no_stream_rule: read_slang -DNO_STREAM_RULE -f rtl/kmr_remote.f kmr_m024_check.sv --top kmr_remote_wb
prep -top kmr_remote_wb
# the small arrays become flops, because write_smt2 takes a read of one that feeds its own write
# enable for a loop
memory_map t:$mem_v2 n:u_data.* %d

[files]
rtl
formal/mutants/kmr_m024_check.sv
