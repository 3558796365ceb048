[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS dk_pkg.sv dk_ckpt_arb.sv dk_ckpt_diag.sv dk_coef_window.sv dk_fv_ckpt_arb.sv --top dk_fv_ckpt_arb
prep -top dk_fv_ckpt_arb
async2sync

[files]
../dk_fv.svh
../../../rtl/pkg/dk_pkg.sv
../../../rtl/pkg/dk_assert.svh
../../../rtl/ckpt/dk_ckpt_arb.sv
../../../rtl/ckpt/dk_ckpt_diag.sv
../../../rtl/regs/dk_coef_window.sv
dk_fv_ckpt_arb.sv
