rtl/ank_pkg.sv
rtl/ank_lg4.sv
rtl/ank_noise_derive.sv
rtl/ank_ctx_queue.sv
rtl/ank_frame.sv
rtl/ank_col_scale.sv
rtl/ank_ingest_h.sv
rtl/ank_ingest_y.sv
rtl/ank_ingest_p.sv
rtl/ank_ingest.sv
dv/unit/ingest/tb_ingest.sv
dv/unit/ingest_eight/tb_ingest_eight.sv
