-F common/files.f
-F core/files.f
