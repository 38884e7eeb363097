+incdir+../../../rtl/common
../../../rtl/common/lhs_pkg.sv
../../../rtl/common/lhs_sync.sv
../../../rtl/common/lhs_hs_sync_src.sv
../../../rtl/common/lhs_hs_sync_dst.sv
../../../rtl/common/lhs_hs_sync.sv
../../../rtl/eng/lhs_eng_dbg.sv
tb_lhs_eng_dbg.sv
