-f dv/unit/pilot/files.f
dv/unit/pilot_small/tb_pilot_small.sv
