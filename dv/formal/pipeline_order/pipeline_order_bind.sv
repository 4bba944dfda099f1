// Vector order properties on every core and its y intake
bind ank_ingest_y pipeline_order_front_sva #(
    .N_ANT(N_ANT)
) u_pipeline_order_front_sva (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_framed(advance && beat),
    .i_tone  (tone),
    .i_symbol(symbol),
    .i_last  (last),
    .i_perr  (pad || index_err),
    .i_pilot (pilot),
    .i_pad   (pad),
    .i_tuser (i_y_tuser),
    .i_valid (o_y_valid),
    .i_ready (i_y_ready),
    .i_y     (o_y)
);

bind ank_core pipeline_order_sva #(
    .N_ANT  (N_ANT),
    .QAM_MAX(QAM_MAX),
    .KMAX   (KMAX)
) u_pipeline_order_sva (
    .i_clk               (i_clk),
    .i_rst_n             (dp_rst_n),
    .i_admit             (yv_valid && yv_ready),
    .i_take_bank         (take_bank),
    .i_admit_y           (yv),
    .i_admit_prior_perr  (pv.perr),
    .i_admit_kmode       (u_rotate.kmode),
    .i_y_packet_start    (u_ingest.u_ingest_y.size_pop),
    .i_prior_packet_pop  (u_ingest.u_ingest_p.size_pop),
    .i_prior_packet_start(u_ingest.u_ingest_p.size_start),
    .i_prior_framed      (u_ingest.u_ingest_p.fifo_push),
    .i_prior_tone        (u_ingest.u_ingest_p.frame_tone),
    .i_prior_symbol      (u_ingest.u_ingest_p.frame_symbol),
    .i_prior_fault       (u_ingest.u_ingest_p.fifo_in.perr),
    .i_prior_entry       (u_ingest.u_ingest_p.fifo_in),
    .i_prior_head        (u_ingest.u_ingest_p.fifo_out),
    .i_prior_taken       (pv_valid && pv_ready),
    .i_bank_ctx          (bank_ctx),
    .i_meta_rdata        (meta_rdata),
    .i_held_code         (u_rotate.code_queue_r[0]),
    .i_chain_valid       (chain_valid),
    .i_chain_half        (chain_half),
    .i_chain_sb          (chain_sb),
    .i_llr_valid         (llr_valid),
    .i_llr_sb            (llr_sb),
    .i_tvalid            (o_llr_tvalid),
    .i_tready            (i_llr_tready),
    .i_tuser             (o_llr_tuser),
    .i_tlast             (o_llr_tlast)
);
