rtl/pkg/dk_pkg.sv
rtl/wrap/dk_rst_sync.sv
rtl/wrap/dk_ram_sp.sv
rtl/top/dk_dsp.sv
