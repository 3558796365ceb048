rtl/pkg/dk_pkg.sv
rtl/diag/dk_diag_pkg.sv
rtl/wrap/dk_rst_sync.sv
rtl/wrap/dk_ram_sp.sv
rtl/cbus/dk_cbus_port.sv
rtl/cbus/dk_loop_reg.sv
rtl/thp/dk_thp_shadow.sv
rtl/thp/dk_thp_prep.sv
rtl/thp/dk_thp_macc.sv
rtl/thp/dk_thp_pair.sv
rtl/thp/dk_thp.sv
rtl/rx/dk_rxcond.sv
rtl/canc/dk_csa_reduce.sv
rtl/canc/dk_csa_comb.sv
rtl/canc/dk_csa_tree.sv
rtl/canc/dk_canc_coef.sv
rtl/canc/dk_canc_fir.sv
rtl/canc/dk_canc_rr.sv
rtl/canc/dk_canc_rr_check.sv
rtl/canc/dk_canc_err.sv
rtl/canc/dk_canc_lms.sv
rtl/canc/dk_echo.sv
rtl/canc/dk_next.sv
rtl/rx/dk_flag_window.sv
rtl/rx/dk_ffe_grad.sv
rtl/rx/dk_ffe_lms.sv
rtl/rx/dk_ffe_step.sv
rtl/rx/dk_ffe_adjoint.sv
rtl/rx/dk_ffe_filt.sv
rtl/rx/dk_ffe_coef.sv
rtl/rx/dk_ffe.sv
rtl/rx/dk_dfe.sv
rtl/rx/dk_mse.sv
rtl/rx/dk_slicer.sv
rtl/timing/dk_strobe.sv
rtl/timing/dk_mm_detector.sv
rtl/timing/dk_timing.sv
rtl/regs/dk_regs_pkg.sv
rtl/regs/dk_counter.sv
rtl/regs/dk_stats.sv
rtl/regs/dk_coef_window.sv
rtl/regs/dk_diag_regs.sv
rtl/regs/dk_regs.sv
rtl/diag/dk_diag.sv
rtl/super/dk_recov.sv
rtl/super/dk_sched.sv
rtl/super/dk_export.sv
rtl/super/dk_super.sv
rtl/ckpt/dk_ckpt_pkg.sv
rtl/ckpt/dk_ckpt_enc.sv
rtl/ckpt/dk_ckpt_dec.sv
rtl/ckpt/dk_ckpt_fix.sv
rtl/ckpt/dk_ckpt_addr.sv
rtl/ckpt/dk_ckpt_arb.sv
rtl/ckpt/dk_ckpt_diag.sv
rtl/ckpt/dk_ckpt_snap.sv
rtl/ckpt/dk_ckpt_rb.sv
rtl/ckpt/dk_ckpt.sv
rtl/top/dk_dsp.sv
