-f rtl/ank_mimo_j.f
-f dv/formal/jobdma_sva/files.f
+incdir+dv/tbj
dv/tb/tb_pkg.sv
dv/tb/tb_apb_master.sv
dv/tb/tb_axi_mem.sv
dv/formal/ownership/ownership_sva.sv
dv/formal/ownership/ownership_bind.sv
dv/formal/out_order/out_order_sva.sv
dv/formal/out_order/out_order_bind.sv
dv/formal/rotate_credit/rotate_credit_sva.sv
dv/formal/rotate_credit/rotate_credit_bind.sv
dv/formal/pipeline_order/pipeline_order_front_sva.sv
dv/formal/pipeline_order/pipeline_order_sva.sv
dv/formal/pipeline_order/pipeline_order_bind.sv
dv/formal/prior_line/prior_line_sva.sv
dv/formal/prior_line/prior_line_bind.sv
dv/formal/pilot_own/pilot_own_sva.sv
dv/formal/pilot_own/pilot_own_bind.sv
dv/formal/pilot_own/pilot_admit_sva.sv
dv/formal/pilot_own/pilot_admit_bind.sv
dv/formal/klimit/klimit_sva.sv
dv/formal/klimit/klimit_bind.sv
dv/formal/ownership/look_sva.sv
dv/formal/ownership/look_bind.sv
dv/tbj/tbj_pkg.sv
dv/tbj/tb_top_j.sv
