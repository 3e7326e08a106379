hnt_dll_ctl.sv
