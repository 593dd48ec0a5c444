# ============================================================================
# M059.eqy  Equivalence of mutant M059 with the DMA packer
# ============================================================================
# The mutant widens the part select that drives the packer's beat, and the
# assignment to the narrower port drops the two added bits again. The job
# takes the packer at the carry width that the DMA input stage gives it.

[gold]
read_slang -DSYNTHESIS gold/gmb_pkg.sv gold/dma/gmb_dma_packer.sv --top gmb_dma_packer -G CARRY_WIDTH=32
prep -top gmb_dma_packer
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS gate/gmb_pkg.sv gate/dma/gmb_dma_packer.sv --top gmb_dma_packer -G CARRY_WIDTH=32
prep -top gmb_dma_packer
memory_map
opt_clean

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
