`verilator_config
// The package carries widths and encodings for every unit, and each unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/hnt_pkg.sv"
// Assertions disable on the asynchronous reset, which Verilator reads as a synchronous use of it.
lint_off -rule SYNCASYNCNET
// The data link layer package serves every unit, and each uses only some of its widths and
// encodings. Its credit decode takes whole DWs and reads only some of their fields.
lint_off -rule UNUSEDPARAM -file "*/hnt_dll_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/hnt_dll_pkg.sv"
