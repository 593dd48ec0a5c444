# ============================================================================
# M036.eqy  Equivalence of mutant M036 with the power controller
# ============================================================================

[gold]
read_slang -DSYNTHESIS gold/gmb_pkg.sv gold/power/gmb_power_ctrl.sv --top gmb_power_ctrl
prep -top gmb_power_ctrl
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS gate/gmb_pkg.sv gate/power/gmb_power_ctrl.sv --top gmb_power_ctrl
prep -top gmb_power_ctrl
memory_map
opt_clean

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
