[tasks]
rnd
counter
canc
ffe
dfe
timing

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
rnd:     read_slang -D SYNTHESIS -D FORMAL dk_fv_sat_rnd.sv --top dk_fv_sat_rnd
counter: read_slang -D SYNTHESIS -D FORMAL -I . dk_counter.sv dk_fv_sat_counter.sv --top dk_fv_sat_counter
canc:    read_slang -D SYNTHESIS -D FORMAL -I . dk_pkg.sv dk_cbus_port.sv dk_canc_coef.sv dk_fv_sat_canc.sv --top dk_fv_sat_canc
ffe:     read_slang -D SYNTHESIS -D FORMAL -I . -G AllTaps=0 dk_pkg.sv dk_ffe_grad.sv dk_ffe_lms.sv dk_ffe_step.sv dk_fv_sat_ffe.sv --top dk_fv_sat_ffe
dfe:     read_slang -D SYNTHESIS -D FORMAL -I . -G ApBuild=0 -G EdgeTaps=1 dk_pkg.sv dk_cbus_port.sv dk_csa_reduce.sv dk_csa_comb.sv dk_flag_window.sv dk_dfe.sv dk_fv_sat_dfe.sv --top dk_fv_sat_dfe
timing:  read_slang -D SYNTHESIS -D FORMAL -I . -G ApBuild=0 dk_pkg.sv dk_cbus_port.sv dk_strobe.sv dk_mm_detector.sv dk_timing.sv dk_fv_sat_timing.sv --top dk_fv_sat_timing
prep

[files]
../../../rtl/pkg/dk_pkg.sv
../../../rtl/pkg/dk_assert.svh
../../../rtl/cbus/dk_cbus_port.sv
../../../rtl/canc/dk_canc_coef.sv
../../../rtl/regs/dk_counter.sv
../../../rtl/rx/dk_ffe_grad.sv
../../../rtl/rx/dk_ffe_lms.sv
../../../rtl/rx/dk_ffe_step.sv
../../../rtl/canc/dk_csa_reduce.sv
../../../rtl/canc/dk_csa_comb.sv
../../../rtl/rx/dk_flag_window.sv
../../../rtl/rx/dk_dfe.sv
../../../rtl/timing/dk_strobe.sv
../../../rtl/timing/dk_mm_detector.sv
../../../rtl/timing/dk_timing.sv
dk_fv_sat_rnd.sv
dk_fv_sat_counter.sv
dk_fv_sat_canc.sv
dk_fv_sat_ffe.sv
dk_fv_sat_dfe.sv
dk_fv_sat_timing.sv
