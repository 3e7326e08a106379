-F ../../../../rtl/common/hnt_wrappers.f
../../../../rtl/dll/hnt_dll_pkg.sv
-F ../../../../rtl/dll/hnt_dll_lcrc.f
tb_hnt_dll_lcrc.sv
