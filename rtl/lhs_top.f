-F common/files.f
-F core/files.f
-F eng/files.f
top/lhs_top.sv
