# MERGE INSTANCE COPIES
# The slang frontend makes a module per instance. Identical copies are
# merged here so that the processors are synthesized once when the
# hierarchy is kept.
set merged_file $::env(RESULTS_DIR)/1_1_merged.rtlil
write_rtlil $merged_file
puts [exec $::env(PYTHON_EXE) [file dirname [info script]]/merge_modules.py $merged_file]
design -reset
read_rtlil $merged_file
hierarchy -check -top $::env(DESIGN_NAME)
