rtl/pkg/dk_pkg.sv
rtl/wrap/dk_ram_sp.sv
rtl/ckpt/dk_ckpt_pkg.sv
rtl/ckpt/dk_ckpt_enc.sv
rtl/ckpt/dk_ckpt_dec.sv
rtl/ckpt/dk_ckpt_fix.sv
rtl/ckpt/dk_ckpt_addr.sv
rtl/ckpt/dk_ckpt_arb.sv
rtl/ckpt/dk_ckpt_diag.sv
rtl/ckpt/dk_ckpt_snap.sv
rtl/ckpt/dk_ckpt_rb.sv
rtl/ckpt/dk_ckpt.sv
