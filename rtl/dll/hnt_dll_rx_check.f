hnt_dll_rx_check.sv
