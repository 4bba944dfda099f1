# Soft reset bound of build J, unbounded, on the register file. Once the DMA
# reports drained, the soft reset ends within SOFT_RESET_CYCLES + 1 clocks. The
# limits task of jobdma_axi proves that the DMA reports drained in the clock
# after the memory's last answer and issues nothing more, so the reset ends
# within SOFT_RESET_CYCLES + 2 clocks of that answer. The cover task shows a
# soft reset that waits for the DMA and ends at the bound.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top fv_jobdma_soft ank_pkg.sv ank_regs.sv fv_jobdma_soft.sv
prep -top fv_jobdma_soft

[files]
rtl/ank_pkg.sv
rtl/ank_regs.sv
dv/formal/jobdma_soft/fv_jobdma_soft.sv
