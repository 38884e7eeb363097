+incdir+../../../rtl/common
../../../rtl/common/lhs_pkg.sv
../../../rtl/common/lhs_sync.sv
../../../rtl/common/lhs_hs_sync_src.sv
../../../rtl/common/lhs_hs_sync_dst.sv
../../../rtl/common/lhs_hs_sync.sv
../../../rtl/core/lhs_tap_pkg.sv
../../../rtl/core/lhs_cmd_queue.sv
../../../rtl/core/lhs_regs_pkg.sv
../../../rtl/core/lhs_regs_tables.sv
../../../rtl/core/lhs_regs_irq.sv
../../../rtl/core/lhs_regs_tmpl.sv
../../../rtl/core/lhs_regs.sv
../../../rtl/core/lhs_tap_ctrl.sv
../../../rtl/core/lhs_tap.sv
tb_lhs_tap.sv
jtag_rbb.c
