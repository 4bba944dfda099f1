dv/formal/jobdma_sva/jobdma_sva.sv
dv/formal/jobdma_sva/jobdma_list_sva.sv
dv/formal/jobdma_sva/jobdma_bind.sv
dv/formal/jobdma_sva/regs_soft_sva.sv
dv/formal/jobdma_sva/regs_soft_bind.sv
