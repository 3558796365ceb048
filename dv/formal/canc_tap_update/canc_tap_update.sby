[tasks]
full
ap

[options]
mode prove
depth 18

[engines]
smtbmc yices

[script]
full: read_slang -D SYNTHESIS -D FORMAL -I . -G ApBuild=0 dk_pkg.sv dk_cbus_port.sv dk_canc_rr.sv dk_canc_err.sv dk_canc_coef.sv dk_fv_canc.sv --top dk_fv_canc
ap:   read_slang -D SYNTHESIS -D FORMAL -I . -G ApBuild=1 dk_pkg.sv dk_cbus_port.sv dk_canc_rr.sv dk_canc_err.sv dk_canc_coef.sv dk_fv_canc.sv --top dk_fv_canc
prep -top dk_fv_canc

[files]
../../../rtl/pkg/dk_pkg.sv
../../../rtl/pkg/dk_assert.svh
../../../rtl/cbus/dk_cbus_port.sv
../../../rtl/canc/dk_canc_rr.sv
../../../rtl/canc/dk_canc_err.sv
../../../rtl/canc/dk_canc_coef.sv
dk_fv_canc.sv
