// Soft reset bound on every register file
bind ank_regs regs_soft_sva u_regs_soft_sva (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_soft_req(o_soft_req),
    .i_drained (i_dma_drained),
    .i_restart (soft_restart)
);
