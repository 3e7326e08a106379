-F ../../../rtl/hnt_top.f
-F ../../../rtl/dll/hnt_dll.f
../tb/hnt_dll_crc_ref_pkg.sv
../tb/hnt_dll_tb_pkg.sv
hnt_dll_loop_tb.sv
