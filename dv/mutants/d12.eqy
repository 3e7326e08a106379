# Default of bank_in set to ones. A bank FIFO writes its memory only under
# push, and a bank without a lane in the cycle gets no push. The replay unit
# is compared as a whole, so that both lane FIFOs (u_new and u_queue) are
# checked at the parameters the unit gives them. Run from the mutant's copy,
# where gold/ holds the unchanged sources, and every register starts from its
# reset value, taken by simulating the reset.

[gold]
plugin -i slang
read_slang --keep-hierarchy -D SYNTHESIS --top hnt_dll_replay gold/rtl/dll/hnt_dll_pkg.sv gold/rtl/common/hnt_fifo.sv gold/rtl/common/hnt_ram_1p.sv gold/rtl/common/hnt_ram_1r1w.sv gold/rtl/dll/hnt_dll_replay_lanes.sv gold/rtl/dll/hnt_dll_replay_acknak.sv gold/rtl/dll/hnt_dll_replay_ring.sv gold/rtl/dll/hnt_dll_replay.sv
hierarchy -top hnt_dll_replay
proc
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w
blackbox hnt_dll_replay_acknak* hnt_dll_replay_ring* hnt_ram_1r1w*
hierarchy -top hnt_dll_replay
flatten
opt_reduce
memory_map
opt -fast

[gate]
plugin -i slang
read_slang --keep-hierarchy -D SYNTHESIS --top hnt_dll_replay rtl/dll/hnt_dll_pkg.sv rtl/common/hnt_fifo.sv rtl/common/hnt_ram_1p.sv rtl/common/hnt_ram_1r1w.sv rtl/dll/hnt_dll_replay_lanes.sv rtl/dll/hnt_dll_replay_acknak.sv rtl/dll/hnt_dll_replay_ring.sv rtl/dll/hnt_dll_replay.sv
hierarchy -top hnt_dll_replay
proc
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w
blackbox hnt_dll_replay_acknak* hnt_dll_replay_ring* hnt_ram_1r1w*
hierarchy -top hnt_dll_replay
flatten
opt_reduce
memory_map
opt -fast

# The bank data and the push that guards it stay inside one partition, so
# the proof sees that the data is written only under push. The FIFO words
# are registers after memory_map and are matched by name.
[match hnt_dll_replay]
gold-nomatch *.bank_in
gate-nomatch *.bank_in
gold-nomatch *.bank_push
gate-nomatch *.bank_push
gold-nomatch *.u_fifo.in_data_i
gate-nomatch *.u_fifo.in_data_i
gold-nomatch *.u_fifo.in_valid_i
gate-nomatch *.u_fifo.in_valid_i
gold-nomatch *.u_fifo.push
gate-nomatch *.u_fifo.push

# One partition for each bank FIFO, one for each lane unit's own logic and
# one for the rest of the replay unit, instead of one for each bit of the
# FIFO words. opt_reduce folds the write enable, which proc repeats for
# every bit, so that memory_map makes one register per word.
[collect hnt_dll_replay]
group /(u_\w+\.g_bank\[\d+\]\.u_fifo)\.count_q/ \1.*
group /u_new\.[^.]*/
group /u_queue\.[^.]*/
group /[^.]*/

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
