hnt_dll_replay_lanes.sv
hnt_dll_replay_acknak.sv
hnt_dll_replay_ring.sv
hnt_dll_replay.sv
