[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS dk_pkg.sv dk_export.sv dk_fv_export.sv --top dk_fv_export
prep -top dk_fv_export
async2sync

[files]
../dk_fv.svh
../../../rtl/pkg/dk_pkg.sv
../../../rtl/pkg/dk_assert.svh
../../../rtl/super/dk_export.sv
dk_fv_export.sv
