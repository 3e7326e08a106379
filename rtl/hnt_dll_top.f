-F common/hnt_wrappers.f
-F dll/hnt_dll.f
