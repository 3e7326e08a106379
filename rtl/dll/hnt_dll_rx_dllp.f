hnt_dll_rx_dllp.sv
