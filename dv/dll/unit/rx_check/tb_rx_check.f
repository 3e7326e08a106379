-F ../../../../rtl/common/hnt_wrappers.f
../../../../rtl/dll/hnt_dll_pkg.sv
-F ../../../../rtl/dll/hnt_dll_rx_check.f
tb_hnt_dll_rx_check.sv
