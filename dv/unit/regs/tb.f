+incdir+../../../rtl/common
../../../rtl/common/lhs_pkg.sv
../../../rtl/core/lhs_cmd_queue.sv
../../../rtl/core/lhs_regs_pkg.sv
../../../rtl/core/lhs_regs_tables.sv
../../../rtl/core/lhs_regs_irq.sv
../../../rtl/core/lhs_regs_tmpl.sv
../../../rtl/core/lhs_regs.sv
regs_model_pkg.sv
tb_lhs_regs.sv
