# m034 changes the default of replay_valid, every bit of which the loop over the links then assigns
# again. The script runs in a folder that holds the sources as gold and a copy with the mutant
# applied as gate, and proves every register and output equal with no assumption on the inputs.

read_slang -I gold/rtl/include gold/rtl/top/kmr_top_events.v gold/rtl/top/kmr_top_ras_merge.v --top kmr_top_events
prep -top kmr_top_events
flatten
opt_clean
rename kmr_top_events gold
design -stash gold

read_slang -I gate/rtl/include gate/rtl/top/kmr_top_events.v gate/rtl/top/kmr_top_ras_merge.v --top kmr_top_events
prep -top kmr_top_events
flatten
opt_clean
rename kmr_top_events gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_struct
equiv_simple -seq 2
equiv_induct
equiv_status -assert
