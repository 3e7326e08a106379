hnt_dll_fc.sv
