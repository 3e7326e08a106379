# The write engine before and after the split of hnt_tx_req_split out of
# hnt_tx_req_wr. Run from the repository root, with the sources of commit
# 30f8855 (the last before the split) under build/split_equiv/gold, as
# doc/formal.rst shows. Every register starts from its reset value, taken by
# simulating the reset.

[gold]
read_slang -D SYNTHESIS --top hnt_tx_req_wr build/split_equiv/gold/hnt_pkg.sv build/split_equiv/gold/hnt_fifo.sv build/split_equiv/gold/hnt_tx_req_pkg.sv build/split_equiv/gold/hnt_tx_req_align.sv build/split_equiv/gold/hnt_tx_req_wr.sv
hierarchy -top hnt_tx_req_wr
proc
flatten
memory_map
opt_clean
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w
hierarchy -top hnt_tx_req_wr

[gate]
read_slang -D SYNTHESIS --top hnt_tx_req_wr rtl/hnt_pkg.sv rtl/common/hnt_fifo.sv rtl/tx/hnt_tx_req_pkg.sv rtl/tx/hnt_tx_req_align.sv rtl/tx/hnt_tx_req_split.sv rtl/tx/hnt_tx_req_wr.sv
hierarchy -top hnt_tx_req_wr
proc
flatten
memory_map
opt_clean
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w
hierarchy -top hnt_tx_req_wr
# Fields of the stage B plan, least significant first
add -wire b_discard_q 11
connect -set b_discard_q u_split.b_q[10:0]
add -wire b_end_q 24
connect -set b_end_q u_split.b_q[34:11]
add -wire b_id_q 8
connect -set b_id_q u_split.b_q[42:35]
add -wire b_last_q 1
connect -set b_last_q u_split.b_q[43]
add -wire b_meta_q 36
connect -set b_meta_q u_split.b_q[79:44]
add -wire b_eop_dw_q 4
connect -set b_eop_dw_q u_split.b_q[83:80]
add -wire b_newest_last_q 1
connect -set b_newest_last_q u_split.b_q[84]
add -wire b_newest_mid_q 1
connect -set b_newest_mid_q u_split.b_q[85]
add -wire b_advance_last_q 1
connect -set b_advance_last_q u_split.b_q[86]
add -wire b_advance_first_q 1
connect -set b_advance_first_q u_split.b_q[87]
add -wire b_rotation_q 6
connect -set b_rotation_q u_split.b_q[93:88]
add -wire b_beats_q 4
connect -set b_beats_q u_split.b_q[97:94]
add -wire b_four_dw_q 1
connect -set b_four_dw_q u_split.b_q[98]
add -wire b_hdr_q 128
connect -set b_hdr_q u_split.b_q[226:99]
add -wire b_abort_q 1
connect -set b_abort_q u_split.b_q[227]

# Registers and nets keep their names, with those that moved below u_split.
# Stage B is one packed struct now, so its fields are named again on the new
# side. The port wires of the instances only repeat the clock, the reset and
# the clear, and are left unmatched so that each stays one input. The new side
# forms req_fire in both modules, so req_fire is matched nowhere and each side
# forms it from the matched handshake.
[match *]
gold-nomatch u_*.clk
gold-nomatch u_*.rst_n
gold-nomatch u_*.clear_i
gate-nomatch u_*.clk
gate-nomatch u_*.rst_n
gate-nomatch u_*.clear_i
gold-nomatch req_fire
gate-nomatch req_fire
gate-nomatch u_split.req_fire
final-gold-match *
gold-match * u_split.\1

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
