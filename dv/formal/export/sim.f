--top-module tb_fv_export
+incdir+rtl/pkg
+incdir+dv/formal
--timescale 1ns/1ps
-Wno-fatal
rtl/pkg/dk_pkg.sv
rtl/super/dk_export.sv
dv/formal/export/dk_fv_export.sv
dv/formal/export/tb_fv_export.sv
