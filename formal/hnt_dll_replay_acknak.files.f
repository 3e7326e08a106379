hnt_dll_pkg.sv
hnt_dll_replay_acknak.sv
hnt_dll_replay_acknak_fv.sv
