../../../rtl/dll/hnt_dll_pkg.sv
../tb/hnt_dll_crc_ref_pkg.sv
hnt_dll_vec_pkg.sv
hnt_dll_crc_tb.sv
