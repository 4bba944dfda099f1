-f rtl/ank_core.f
rtl/ank_job_land.sv
rtl/ank_job_rdissue.sv
rtl/ank_job_hread.sv
rtl/ank_job_lread.sv
rtl/ank_job_yread.sv
rtl/ank_job_pread.sv
rtl/ank_job_llrwr.sv
rtl/ank_job_fetch.sv
rtl/ank_job_retire.sv
rtl/ank_job_axi.sv
rtl/ank_job_regs.sv
rtl/ank_jobdma.sv
rtl/ank_mimo_j.sv
