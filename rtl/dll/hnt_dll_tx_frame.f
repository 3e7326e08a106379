hnt_dll_tx_frame.sv
