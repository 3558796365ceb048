[options]
mode bmc
depth 1

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS dk_pkg.sv dk_ckpt_pkg.sv dk_ckpt_enc.sv dk_ckpt_dec.sv dk_ckpt_fix.sv dk_fv_secded.sv --top dk_fv_secded
prep -top dk_fv_secded

[files]
../dk_fv.svh
../../../rtl/pkg/dk_pkg.sv
../../../rtl/pkg/dk_assert.svh
../../../rtl/ckpt/dk_ckpt_pkg.sv
../../../rtl/ckpt/dk_ckpt_enc.sv
../../../rtl/ckpt/dk_ckpt_dec.sv
../../../rtl/ckpt/dk_ckpt_fix.sv
dk_fv_secded.sv
