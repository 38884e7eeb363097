+incdir+.
lhs_tb_mem_if.sv
lhs_mbist_tb_pkg.sv
