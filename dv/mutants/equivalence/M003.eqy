# ============================================================================
# M003.eqy  Equivalence of mutant M003 with the record check
# ============================================================================

[gold]
read_slang -DSYNTHESIS gold/gmb_pkg.sv gold/control/gmb_record_multiplier.sv gold/control/gmb_record_check.sv --top gmb_record_check
prep -top gmb_record_check
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS gate/gmb_pkg.sv gate/control/gmb_record_multiplier.sv gate/control/gmb_record_check.sv --top gmb_record_check
prep -top gmb_record_check
memory_map
opt_clean

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
