# Ring registers and retire unit with a job table and soft resets, unbounded
# by k-induction of depth 4 on the lemmas of the harness.
# RING_TAIL advances by one slot per status response, in ring order, never
# passes RING_FETCH or RING_HEAD, and takes RING_HEAD when a soft reset ends.
# A status write goes to the oldest job's descriptor, after its LLR writes are
# answered and the unit pointers are past the job, with no other status write
# in flight, and it carries the job's PRIOR_ERR and EXTR. All ten unit
# pointers are modelled, drive the retire unit's own gate and never fall
# behind RING_TAIL. Rings of up to 8 slots at base 0. The cover task shows a ring wrap, a retire during
# the drain and a status write with PRIOR_ERR and EXTR.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top fv_jobdma_ring ank_pkg.sv ank_job_regs.sv ank_job_retire.sv fv_jobdma_ring.sv
prep -top fv_jobdma_ring

[files]
rtl/ank_pkg.sv
rtl/ank_job_regs.sv
rtl/ank_job_retire.sv
dv/formal/jobdma_ring/fv_jobdma_ring.sv
