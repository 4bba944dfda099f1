rtl/ank_pkg.sv
rtl/ank_order_table.sv
rtl/ank_pilot_cos.sv
-f rtl/macros.f
rtl/ank_ram_sp_macro.sv
rtl/ank_ram_sp.sv
rtl/ank_ram_1r1w_macro.sv
rtl/ank_ram_1r1w.sv
rtl/ank_regs.sv
rtl/ank_ctx_queue.sv
rtl/ank_lg4.sv
rtl/ank_noise_derive.sv
rtl/ank_frame.sv
rtl/ank_col_scale.sv
rtl/ank_ingest_h.sv
rtl/ank_ingest_y.sv
rtl/ank_ingest_p.sv
rtl/ank_ingest.sv
rtl/ank_cordic_vec.sv
rtl/ank_cordic_rot.sv
rtl/ank_qrd_delay.sv
rtl/ank_qrd_pass.sv
rtl/ank_qrd_chain.sv
rtl/ank_qrd_square.sv
rtl/ank_qrd_stage.sv
rtl/ank_qrd_last.sv
rtl/ank_qrd_kcode.sv
rtl/ank_qrd_kcut.sv
rtl/ank_qrd.sv
rtl/ank_rstore.sv
rtl/ank_rotate_phase.sv
rtl/ank_rotate.sv
rtl/ank_prior_line.sv
rtl/ank_mcu_scale.sv
rtl/ank_mcu_region.sv
rtl/ank_mcu_order.sv
rtl/ank_mcu_branch.sv
rtl/ank_mcu_u.sv
rtl/ank_mcu_prior.sv
rtl/ank_mcu.sv
rtl/ank_sortnet.sv
rtl/ank_merge.sv
rtl/ank_sort_halves.sv
rtl/ank_sorter.sv
rtl/ank_paths.sv
rtl/ank_layer_rrot_low.sv
rtl/ank_layer_rrot_high.sv
rtl/ank_layer_rrot.sv
rtl/ank_pilot_tap_pq.sv
rtl/ank_pilot_tap.sv
rtl/ank_layer.sv
rtl/ank_pilot_acc.sv
rtl/ank_pilot_cordic.sv
rtl/ank_pilot_table.sv
rtl/ank_pilot.sv
rtl/ank_llr_min.sv
rtl/ank_llr_scale.sv
rtl/ank_llr.sv
rtl/ank_out_fifo.sv
rtl/ank_out.sv
rtl/ank_core.sv
