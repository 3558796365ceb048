[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I . dk_pkg.sv dk_recov.sv dk_fv_recov.sv --top dk_fv_recov
prep -top dk_fv_recov

[files]
../../../rtl/pkg/dk_pkg.sv
../../../rtl/pkg/dk_assert.svh
../../../rtl/super/dk_recov.sv
dk_fv_recov.sv
