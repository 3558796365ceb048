rtl/pkg/dk_pkg.sv
rtl/wrap/dk_rst_sync.sv
rtl/wrap/dk_ram_sp.sv
rtl/cbus/dk_cbus_port.sv
rtl/thp/dk_thp_shadow.sv
rtl/thp/dk_thp_prep.sv
rtl/thp/dk_thp_pair.sv
rtl/thp/dk_thp.sv
rtl/rx/dk_rxcond.sv
rtl/canc/dk_csa_tree.sv
rtl/canc/dk_canc_coef.sv
rtl/canc/dk_canc_fir.sv
rtl/canc/dk_echo.sv
rtl/canc/dk_next.sv
rtl/rx/dk_ffe.sv
rtl/rx/dk_mse.sv
rtl/rx/dk_slicer.sv
rtl/timing/dk_strobe.sv
rtl/timing/dk_mm_detector.sv
rtl/timing/dk_timing.sv
rtl/regs/dk_counter.sv
rtl/regs/dk_coef_window.sv
rtl/regs/dk_regs.sv
rtl/top/dk_dsp.sv
