# Pilot list reader of the DMA with its burst issue, landing buffer and
# stream side, bounded at depth 17, at a landing buffer of 4 beats, against a
# job table of jobs of 1 to 16 vectors with lists of up to 15 entries in the
# first 256 beats, entry indices from 0 to 31 or with every upper bit set,
# any codes and any error responses. A y vector of a
# job with a list carries the mark exactly when a reference walk of the list
# beats, in the order they came, has taken an entry of its index, with that
# entry's codes, and a job's last vector leaves no taken entry behind. The
# reader examines at most the job's count of entries and reads only inside
# the list. The cover task shows a mark after a skipped entry, a list that
# ends in an error and a mark in a later job, each within 17 steps. Deeper
# bounds grow by about 2.5 times a step (step 18 took 6 minutes).
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 17
cover: mode cover
cover: depth 24

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top fv_jobdma_list ank_pkg.sv ank_ram_1r1w.sv ank_job_land.sv ank_job_rdissue.sv ank_job_lread.sv fv_jobdma_list.sv
prep -top fv_jobdma_list

[files]
rtl/ank_pkg.sv
rtl/ank_job_land.sv
rtl/ank_job_rdissue.sv
rtl/ank_job_lread.sv
dv/formal/jobdma_list/ank_ram_1r1w.sv
dv/formal/jobdma_list/fv_jobdma_list.sv
