-Wno-fatal
-Wno-lint
-Wno-style
+incdir+rtl/pkg
--top-module dk_fv_recov_tb
rtl/pkg/dk_pkg.sv
rtl/super/dk_recov.sv
dv/formal/recov_progress/dk_fv_recov.sv
dv/formal/recov_progress/dk_fv_recov_tb.sv
