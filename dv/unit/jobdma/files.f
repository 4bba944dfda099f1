rtl/ank_pkg.sv
-f rtl/macros.f
rtl/ank_ram_1r1w_macro.sv
rtl/ank_ram_1r1w.sv
rtl/ank_job_regs.sv
rtl/ank_job_fetch.sv
rtl/ank_job_rdissue.sv
rtl/ank_job_land.sv
rtl/ank_job_hread.sv
rtl/ank_job_lread.sv
rtl/ank_job_yread.sv
rtl/ank_job_pread.sv
rtl/ank_job_llrwr.sv
rtl/ank_job_retire.sv
rtl/ank_job_axi.sv
rtl/ank_jobdma.sv
dv/formal/jobdma_sva/jobdma_sva.sv
dv/formal/jobdma_sva/jobdma_list_sva.sv
dv/formal/jobdma_sva/jobdma_bind.sv
+incdir+dv/unit/jobdma
dv/tb/tb_axis_rules.sv
dv/tb/tb_axi_mem.sv
dv/unit/jobdma/tb_jobdma.sv
