-Wno-fatal
-Wno-lint
-Wno-style
-CFLAGS -O1
+incdir+rtl/pkg
--top-module dk_fv_canc_tb
rtl/pkg/dk_pkg.sv
rtl/cbus/dk_cbus_port.sv
rtl/canc/dk_canc_rr.sv
rtl/canc/dk_canc_err.sv
rtl/canc/dk_canc_coef.sv
dv/formal/canc_tap_update/dk_fv_canc.sv
dv/formal/canc_tap_update/dk_fv_canc_bench.sv
dv/formal/canc_tap_update/dk_fv_canc_tb.sv
