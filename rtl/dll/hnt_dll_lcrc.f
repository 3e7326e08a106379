hnt_dll_lcrc_pkg.sv
hnt_dll_lcrc.sv
