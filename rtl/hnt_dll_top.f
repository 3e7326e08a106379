-F common/hnt_wrappers.f
dll/hnt_dll_pkg.sv
-F dll/hnt_dll_ctl.f
-F dll/hnt_dll_rx_dllp.f
-F dll/hnt_dll_fc.f
-F dll/hnt_dll_tx_frame.f
-F dll/hnt_dll_lcrc.f
-F dll/hnt_dll_replay.f
-F dll/hnt_dll_rx_check.f
-F dll/hnt_dll_tx_mux.f
dll/hnt_dll_top.sv
