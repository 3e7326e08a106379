../../../rtl/dll/hnt_dll_pkg.sv
-F ../../../rtl/dll/hnt_dll_lcrc.f
hnt_dll_vec_pkg.sv
hnt_dll_lcrc_tb.sv
