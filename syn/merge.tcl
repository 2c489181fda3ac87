# Synthesis hook run after the front end: the slang front end elaborates a
# module per instance, so the per-instance modules that come out identical
# are merged and each distinct unit is synthesized once. Library cells and
# macros are kept by name.
set fm_instances $::env(RESULTS_DIR)/1_0_instances.rtlil
set fm_merged $::env(RESULTS_DIR)/1_0_merged.rtlil
write_rtlil $fm_instances
puts [exec python3 $::env(FM_SYN_DIR)/elab_dedup.py $fm_instances $fm_merged]
design -reset
read_rtlil $fm_merged
hierarchy -check -top $::env(DESIGN_NAME)
file delete $fm_instances
