+incdir+../../../rtl/common
../../../rtl/common/lhs_pkg.sv
../../../rtl/core/lhs_cmd_queue.sv
../../../rtl/core/lhs_regs.sv
regs_model_pkg.sv
tb_lhs_regs.sv
