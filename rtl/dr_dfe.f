rtl/common/dr_pkg.sv
rtl/common/dr_ram_pkg.sv
rtl/common/dr_reset_sync.sv
rtl/common/dr_delay.sv
rtl/common/dr_onehot_mux.sv
rtl/common/dr_fifo.sv
rtl/common/dr_cmul3.sv
rtl/common/dr_ram_1rw_macro.sv
rtl/common/dr_ram_1r1w_macro.sv
rtl/common/dr_ram_tiles.sv
rtl/common/dr_ram_1rw.sv
rtl/common/dr_ram_1r1w_mask.sv
rtl/common/dr_ram_1r1w.sv
rtl/common/dr_ram_2r1w.sv
rtl/common/dr_rsqrt_seed.sv
rtl/common/dr_rsqrt.sv
rtl/duc/dr_duc_tables_pkg.sv
rtl/duc/dr_duc_pkg.sv
rtl/duc/dr_duc_feed.sv
rtl/duc/dr_duc_halfband.sv
rtl/duc/dr_duc_x3.sv
rtl/duc/dr_duc_nco.sv
rtl/duc/dr_duc.sv
rtl/rx/dr_ddc_pkg.sv
rtl/rx/dr_ddc_schedule_check.sv
rtl/rx/dr_ddc_x3.sv
rtl/rx/dr_ddc_halfband.sv
rtl/rx/dr_ddc_out.sv
rtl/rx/dr_ddc.sv
rtl/rx/dr_rx_tables_pkg.sv
rtl/rx/dr_rx_agc_meter.sv
rtl/rx/dr_rx_agc_comp.sv
rtl/rx/dr_rx_agc.sv
rtl/rx/dr_rx_path.sv
rtl/cfr/dr_cfr_tables_pkg.sv
rtl/cfr/dr_cfr_pkg.sv
rtl/cfr/dr_cfr_det.sv
rtl/cfr/dr_cfr_gen.sv
rtl/cfr/dr_cfr_table.sv
rtl/cfr/dr_cfr_stage.sv
rtl/cfr/dr_cfr_pulse.sv
rtl/cfr/dr_clip_seed.sv
rtl/cfr/dr_clip_rsqrt.sv
rtl/cfr/dr_clip.sv
rtl/cfr/dr_cfr.sv
rtl/dpd/dr_dpd_bin_edges.sv
rtl/dpd/dr_dpd_bin.sv
rtl/dpd/dr_dpd_bank.sv
rtl/dpd/dr_dpd_branch.sv
rtl/dpd/dr_dpd_act.sv
rtl/txout/dr_txout_ramp.sv
rtl/txout/dr_txout_protect.sv
rtl/txout/dr_txout_meter.sv
rtl/txout/dr_txout.sv
rtl/regs/dr_regs_pkg.sv
rtl/regs/dr_regs_counter.sv
rtl/regs/dr_regs_rx.sv
rtl/regs/dr_regs_forward.sv
rtl/regs/dr_regs_actuator.sv
rtl/regs/dr_regs_irq.sv
rtl/regs/dr_regs_port.sv
rtl/regs/dr_regs.sv
rtl/tdd/dr_tdd_rx.sv
rtl/tdd/dr_tdd.sv
rtl/top/dr_dpd_arb.sv
rtl/top/dr_nco_sync_select.sv
rtl/top/dr_path.sv
rtl/top/dr_dfe.sv
rtl/adapt/dr_fp_round.sv
rtl/adapt/dr_fp_mul.sv
rtl/adapt/dr_fp_add.sv
rtl/adapt/dr_fp_cmac.sv
rtl/adapt/dr_fp_from_int.sv
rtl/adapt/dr_solve_pkg.sv
rtl/adapt/dr_solve_intake.sv
rtl/adapt/dr_solve_pivot.sv
rtl/adapt/dr_solve_seq.sv
rtl/adapt/dr_solve_datapath.sv
rtl/adapt/dr_solve.sv
rtl/adapt/dr_corr_basis.sv
rtl/adapt/dr_corr_mac.sv
rtl/adapt/dr_corr.sv
rtl/adapt/dr_loop_ratio.sv
rtl/adapt/dr_loop_paths.sv
rtl/adapt/dr_loop_writer.sv
rtl/adapt/dr_loop_regen.sv
rtl/adapt/dr_loop_sets.sv
rtl/adapt/dr_loop_judge.sv
rtl/adapt/dr_loop_visit.sv
rtl/adapt/dr_loop.sv
rtl/adapt/dr_cap_buffer.sv
rtl/adapt/dr_cap.sv
rtl/adapt/dr_align_taps.sv
rtl/adapt/dr_align_mac.sv
rtl/adapt/dr_align_peak.sv
rtl/adapt/dr_align_frac.sv
rtl/adapt/dr_align_interp.sv
rtl/adapt/dr_align_scale.sv
rtl/adapt/dr_align_gain.sv
rtl/adapt/dr_align.sv
rtl/adapt/dr_adapt_regs.sv
rtl/adapt/dr_adapt.sv
