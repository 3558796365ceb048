--top-module tb_fv_secded
+incdir+rtl/pkg
+incdir+dv/formal
--timescale 1ns/1ps
-Wno-fatal
rtl/pkg/dk_pkg.sv
rtl/ckpt/dk_ckpt_pkg.sv
rtl/ckpt/dk_ckpt_enc.sv
rtl/ckpt/dk_ckpt_dec.sv
rtl/ckpt/dk_ckpt_fix.sv
dv/formal/secded/dk_fv_secded.sv
dv/formal/secded/tb_fv_secded.sv
