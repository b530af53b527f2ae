# Descriptor takes of the LLR input must not see the head's tag or length in
# the same cycle, and the decision loop must not read the code tables. Run
# from the repository root, e.g. yosys -q syn/head_cone.ys
read_slang --ignore-assertions -f rtl/pfc.f --top pfc_rmrx
hierarchy -top pfc_rmrx
proc
flatten
opt_clean
splitnets -ports

# CONES OF THE TAKES
# The search stops at every register and memory cell.
select -set take w:dec_head_bind w:dec_head_lost %u %ci*:-$adff,$dff,$adffe,$dffe,$sdff,$sdffe,$aldff,$dffsr,$mem_v2,$memrd,$memrd_v2

# TAG AND LENGTH BITS
# desc_t holds the tag in bits 43:28 and the length in bits 27:4, on the head
# and on the entry behind it.
select -set fields w:dec_head\[[4-9]\] w:dec_head\[[1-3][0-9]\] w:dec_head\[4[0-3]\] w:dec_next\[[4-9]\] w:dec_next\[[1-3][0-9]\] w:dec_next\[4[0-3]\] %u %u %u %u %u
select -assert-any @fields
select -assert-none @take @fields %i

# CONE OF THE DECISION LOOP
# The consume count and the next window, back to the registers
select -set loop w:consume* w:u_buf.window_next* %u %ci*:-$adff,$dff,$adffe,$dffe,$sdff,$sdffe,$aldff,$dffsr,$mem_v2,$memrd,$memrd_v2
select -assert-any @loop w:u_buf.window_q* %i

# CODE TABLE BITS
select -set table w:code*
select -assert-any @table
select -assert-none @loop @table %i
select -assert-none @take @table %i
