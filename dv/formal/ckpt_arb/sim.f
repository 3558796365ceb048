--top-module tb_fv_ckpt_arb
+incdir+rtl/pkg
+incdir+dv/formal
--timescale 1ns/1ps
-Wno-fatal
rtl/pkg/dk_pkg.sv
rtl/ckpt/dk_ckpt_arb.sv
rtl/ckpt/dk_ckpt_diag.sv
rtl/regs/dk_coef_window.sv
dv/formal/ckpt_arb/dk_fv_ckpt_arb.sv
dv/formal/ckpt_arb/tb_fv_ckpt_arb.sv
