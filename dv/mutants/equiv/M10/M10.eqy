# M10: head_valid of wr_vit_acs leaves reset set instead of clear
#
# Only a job start moves the forward pass out of AC_IDLE, and the start clears head_valid in the
# same cycle, so the flag is never read while it differs. The flag is kept out of the match points,
# and the control registers that it can reach form one partition, which PDR proves from reset.
# Every other partition is identical logic between match points.

[gold]
read_slang --top wr_vit_acs rtl/common/wr_pkg.sv rtl/wr_vit/wr_vit_acs.sv
prep -top wr_vit_acs
memory_map

[gate]
read_slang --top wr_vit_acs rtl/common/wr_pkg.sv build/mutants_equiv/M10/wr_vit_acs.sv
prep -top wr_vit_acs
memory_map

[match wr_vit_acs]
gold-nomatch head_valid,head_kept
gate-nomatch head_valid,head_kept

[collect wr_vit_acs]
join *

[partition wr_vit_acs]
merge state,next_valid,read_in_flight,words_requested,rd_en,word_head,word_next,word_push,word_pop,step_end,last_step_end
name control state

[strategy control]
apply wr_vit_acs.control
use sby
engine abc pdr

[strategy identical]
noapply wr_vit_acs.control
apply *
use sat
depth 2
