# Read burst issue of one DMA reader against its landing buffer, unbounded, at
# a landing buffer of 20 beats, 8 bursts in flight and an issue permit that
# comes and goes freely: the beats in flight and the beats held never exceed
# the buffer, the burst limit holds, a burst is offered only under the permit,
# and every burst has 1 to 16 beats within its 4 KB page. Under a free hold
# input a waiting legal job is not taken, and the granted pointer rests on the
# job being cut or, with no burst left, on the walk. The cover task shows a
# full buffer, the burst limit, a grant in the clock after one without the
# permit and a held job with its granted pointer two or more jobs behind.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top fv_jobdma_land ank_pkg.sv ank_job_rdissue.sv fv_jobdma_land.sv
prep -top fv_jobdma_land

[files]
rtl/ank_pkg.sv
rtl/ank_job_rdissue.sv
dv/formal/jobdma_land/fv_jobdma_land.sv
