# m027 changes dat_entry only while dat_known is low. The script runs in a folder that holds the
# sources as gold and a copy with the mutant applied as gate. dat_entry is left out of the matching
# (m027.unmatched) because it differs by construction, and every other register and output is then
# proved equal by induction, with no assumption on the inputs.

read_slang -I gold/rtl/include gold/rtl/remote/kmr_remote_tracker.v gold/rtl/common/kmr_fifo.v --top kmr_remote_tracker
prep -top kmr_remote_tracker
flatten
memory_map
opt_clean
rename kmr_remote_tracker gold
design -stash gold

read_slang -I gate/rtl/include gate/rtl/remote/kmr_remote_tracker.v gate/rtl/common/kmr_fifo.v --top kmr_remote_tracker
prep -top kmr_remote_tracker
flatten
memory_map
opt_clean
rename kmr_remote_tracker gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist gold/formal/mutants/m027.unmatched gold gate equiv
hierarchy -top equiv
async2sync
equiv_struct
equiv_simple -seq 2
equiv_induct
equiv_status -assert
