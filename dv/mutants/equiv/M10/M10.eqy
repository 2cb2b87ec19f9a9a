# Equivalence of mutant M10

# The mutant sets head_valid of wr_vit_acs in reset instead of clearing it. Only a job start takes
# the forward pass out of AC_IDLE, and the start clears head_valid in the same cycle, so the flag
# is never read while the two designs differ. head_valid and head_kept are kept out of the match
# points, and the control registers they reach form one partition. k-induction cannot close it,
# because an unreachable state can hide the difference for any number of cycles, so PDR proves it
# from reset. Every other partition is identical logic between match points. The metric arrays
# are read as plain registers, because as memories they map into about 15,000 write multiplexers,
# which made partitioning alone take minutes.

[gold]
read_slang --top wr_vit_acs --no-implicit-memories rtl/common/wr_pkg.sv rtl/wr_vit/wr_vit_acs.sv
prep -top wr_vit_acs
memory_map

[gate]
read_slang --top wr_vit_acs --no-implicit-memories rtl/common/wr_pkg.sv build/mutants_equiv/M10/wr_vit_acs.sv
prep -top wr_vit_acs
memory_map

[collect wr_vit_acs]
join *

# Nets that differ
[match wr_vit_acs]
gold-nomatch head_valid,head_kept
gate-nomatch head_valid,head_kept

# Control registers that read them, with the nets that tie them to the job state
[partition wr_vit_acs]
merge state,next_valid,read_in_flight,words_requested,rd_en,word_head,word_next,word_push,word_pop,step_end,last_step_end
name control state

[strategy control]
apply wr_vit_acs.control
use sby
engine abc pdr

# Identical logic, with a word-level solver for what SAT does not finish
[strategy identical]
noapply wr_vit_acs.control
apply *
use sat
depth 2
timeout 20

[strategy wide]
noapply wr_vit_acs.control
apply *
use sby
engine smtbmc bitwuzla
depth 2
