-F ../../../../rtl/common/hnt_wrappers.f
../../../../rtl/dll/hnt_dll_pkg.sv
-F ../../../../rtl/dll/hnt_dll_rx_dllp.f
tb_hnt_dll_rx_dllp.sv
