-F common/files.f
