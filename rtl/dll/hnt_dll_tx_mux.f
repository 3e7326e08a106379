hnt_dll_tx_mux.sv
