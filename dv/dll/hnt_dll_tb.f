-F ../../rtl/hnt_dll_top.f
tb/hnt_dll_crc_ref_pkg.sv
tb/hnt_dll_tb_pkg.sv
tb/hnt_dll_tb.sv
+incdir+tb
