-F ../../rtl/hnt_dll_top_macros.f
hnt_dll_lcrc_rx.sv
