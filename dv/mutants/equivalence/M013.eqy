# ============================================================================
# M013.eqy  Equivalence of mutant M013 with the record check
# ============================================================================
# The mutant changes the reset value of limit_valid_r. The step register and both
# scan flags are left unmatched, so each partition that reads them holds
# them as state, and a PDR proof covers every input sequence, resets
# included. Every register starts from zero in both copies and X
# propagation is off, which keeps each partition to seconds. Only
# registers and ports are matched, to keep the partition count low.

[gold]
read_slang -DSYNTHESIS gold/gmb_pkg.sv gold/control/gmb_record_multiplier.sv gold/control/gmb_record_check.sv --top gmb_record_check
prep -top gmb_record_check
memory_map
opt_clean
setundef -zero -init

[gate]
read_slang -DSYNTHESIS gate/gmb_pkg.sv gate/control/gmb_record_multiplier.sv gate/control/gmb_record_check.sv --top gmb_record_check
prep -top gmb_record_check
memory_map
opt_clean
setundef -zero -init

[match *]
nodefault
gold-nomatch step_r
gold-nomatch limit_valid_r
gold-nomatch xm_valid_r
gold-match *_r
gold-match i_*
gold-match o_*

[strategy sby]
use sby
depth 4
engine abc pdr
xprop off
