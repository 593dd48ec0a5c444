# ============================================================================
# M046.eqy  Equivalence of mutant M046 with the read scheduler
# ============================================================================
# The mutant changes the reset value of resume_on_r, which only the resume
# check of stage F reads. The check counts only for a request that was
# accepted, and a request is accepted only after a wake, which loads the
# register. The proof therefore takes the whole read scheduler and leaves
# resume_on_r, running_r and the valid flags of stages A to E unmatched, so
# the partitions that read them hold them as state. Every register starts
# from zero in both copies and X propagation is off. A PDR proof of each
# partition covers every input sequence, resets included.

[gold]
read_slang -DSYNTHESIS gold/gmb_pkg.sv gold/common/gmb_sync_fifo.sv gold/buffer/gmb_read_base.sv gold/buffer/gmb_read_address.sv gold/buffer/gmb_read_issue.sv gold/buffer/gmb_read_scheduler.sv --top gmb_read_scheduler
prep -top gmb_read_scheduler
flatten
memory_map
opt_clean
setundef -zero -init

[gate]
read_slang -DSYNTHESIS gate/gmb_pkg.sv gate/common/gmb_sync_fifo.sv gate/buffer/gmb_read_base.sv gate/buffer/gmb_read_address.sv gate/buffer/gmb_read_issue.sv gate/buffer/gmb_read_scheduler.sv --top gmb_read_scheduler
prep -top gmb_read_scheduler
flatten
memory_map
opt_clean
setundef -zero -init

[match *]
nodefault
gold-nomatch running_r
gold-nomatch u_base.a_valid_r
gold-nomatch u_base.b_valid_r
gold-nomatch u_base.c_valid_r
gold-nomatch u_base.d_valid_r
gold-nomatch u_address.e_valid_r
gold-nomatch u_address.resume_on_r
gold-match *_r
gold-match i_*
gold-match o_*

[strategy sby]
use sby
depth 4
engine abc pdr
xprop off
