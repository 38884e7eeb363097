-F common/files.f
-F eng/files.f
