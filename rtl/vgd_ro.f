-F common.f
