# Prior reader of the DMA with its burst issue, landing buffer and stream
# side, unbounded, at a landing buffer of 20 beats, against a job table of
# small jobs with and without APRIORI, under a free hold input. The beats in
# flight and the beats held never exceed the buffer, at most 8 bursts are in
# flight, every burst has 1 to 16 beats within its 4 KB page, and bursts and
# records belong to legal jobs with APRIORI that are still in the table. The
# RAM wrapper is replaced by ank_ram_1r1w.sv of this folder, which holds no
# data. The cover task shows a full buffer, the burst limit and a job's last
# record.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top fv_jobdma_pread ank_pkg.sv ank_ram_1r1w.sv ank_job_land.sv ank_job_rdissue.sv ank_job_pread.sv fv_jobdma_pread.sv
prep -top fv_jobdma_pread

[files]
rtl/ank_pkg.sv
rtl/ank_job_land.sv
rtl/ank_job_rdissue.sv
rtl/ank_job_pread.sv
dv/formal/jobdma_land/ank_ram_1r1w.sv
dv/formal/jobdma_land/fv_jobdma_pread.sv
