# AXI port of the DMA, unbounded, in three tasks (wlast and route by
# k-induction of depth 12 on the lemmas of the harness). limits: at most 16 read and
# 16 write bursts outstanding, the fixed read priority (y, priors, H,
# descriptors), no new address during a soft reset, and the drained report.
# wlast: W behind its address and WLAST on exactly the last beat of every
# burst, followed on one freely picked burst. route: every write response
# reaches the unit of its kind, followed on one freely picked write, and
# every read beat reaches the reader of its ID.
# The cover task shows 16 reads and 16 writes in flight, a status response
# during a soft reset, a drained soft reset after traffic, a prior read
# granted over H and a descriptor, and the last beat of a prior burst.
[tasks]
limits
wlast
route
cover

[options]
limits: mode prove
wlast: mode prove
wlast: depth 12
route: mode prove
route: depth 12
cover: mode cover
cover: depth 24

[engines]
limits: abc pdr
wlast: smtbmc yices
route: smtbmc yices
cover: smtbmc yices

[script]
limits: read_slang -D SYNTHESIS -D CHECK_LIMITS --top fv_jobdma_axi ank_pkg.sv ank_job_axi.sv fv_jobdma_axi.sv
wlast: read_slang -D SYNTHESIS -D CHECK_WLAST --top fv_jobdma_axi ank_pkg.sv ank_job_axi.sv fv_jobdma_axi.sv
route: read_slang -D SYNTHESIS -D CHECK_ROUTE --top fv_jobdma_axi ank_pkg.sv ank_job_axi.sv fv_jobdma_axi.sv
cover: read_slang -D SYNTHESIS --top fv_jobdma_axi ank_pkg.sv ank_job_axi.sv fv_jobdma_axi.sv
prep -top fv_jobdma_axi

[files]
rtl/ank_pkg.sv
rtl/ank_job_axi.sv
dv/formal/jobdma_axi/fv_jobdma_axi.sv
