-Wno-fatal
-Wno-lint
-Wno-style
-CFLAGS -O1
+incdir+rtl/pkg
--top-module dk_fv_sat_tb
rtl/pkg/dk_pkg.sv
rtl/cbus/dk_cbus_port.sv
rtl/canc/dk_csa_reduce.sv
rtl/canc/dk_canc_coef.sv
rtl/regs/dk_counter.sv
rtl/rx/dk_ffe_grad.sv
rtl/rx/dk_ffe_lms.sv
rtl/rx/dk_ffe_step.sv
rtl/canc/dk_csa_comb.sv
rtl/rx/dk_flag_window.sv
rtl/rx/dk_dfe.sv
rtl/timing/dk_strobe.sv
rtl/timing/dk_mm_detector.sv
rtl/timing/dk_timing.sv
dv/formal/sat_no_wrap/dk_fv_sat_counter.sv
dv/formal/sat_no_wrap/dk_fv_sat_canc.sv
dv/formal/sat_no_wrap/dk_fv_sat_ffe.sv
dv/formal/sat_no_wrap/dk_fv_sat_dfe.sv
dv/formal/sat_no_wrap/dk_fv_sat_timing.sv
dv/formal/sat_no_wrap/dk_fv_sat_tb.sv
