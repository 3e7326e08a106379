hnt_dll_rx_check_pkg.sv
hnt_dll_rx_check_frame.sv
hnt_dll_rx_check.sv
