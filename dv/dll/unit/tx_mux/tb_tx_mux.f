../../../../rtl/dll/hnt_dll_pkg.sv
-F ../../../../rtl/dll/hnt_dll_tx_mux.f
tb_hnt_dll_tx_mux.sv
