-f dv/unit/pilot/files.f
dv/unit/pilot_eight/tb_pilot_eight.sv
