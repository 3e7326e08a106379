hnt_dll_pkg.sv
-F hnt_dll_ctl.f
-F hnt_dll_rx_dllp.f
-F hnt_dll_fc.f
-F hnt_dll_tx_frame.f
-F hnt_dll_lcrc.f
-F hnt_dll_replay.f
-F hnt_dll_rx_check.f
-F hnt_dll_tx_mux.f
hnt_dll_top.sv
