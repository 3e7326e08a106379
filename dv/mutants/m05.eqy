# Default of the message beat set to ones, which reaches only the data DWs
# after the end DW of the message. The unit is wrapped so that the beat counts
# only while msg_valid_o is high, and then only in its sop, eop, eop_dw and
# the data DWs up to eop_dw, which is all that a valid beat carries. Every
# other output is compared in every cycle. Run from the mutant's copy, where
# gold/ holds the unchanged sources, and every register starts from its reset
# value, taken by simulating the reset.

[gold]
plugin -i slang
read_slang -D SYNTHESIS --top hnt_msg_err_qualified gold/rtl/hnt_pkg.sv gold/rtl/ctl/hnt_msg_err.sv gold/dv/mutants/hnt_msg_err_qualified.sv
hierarchy -top hnt_msg_err_qualified
proc
flatten
memory_map
opt -fast
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w
hierarchy -top hnt_msg_err_qualified

[gate]
plugin -i slang
read_slang -D SYNTHESIS --top hnt_msg_err_qualified rtl/hnt_pkg.sv rtl/ctl/hnt_msg_err.sv dv/mutants/hnt_msg_err_qualified.sv
hierarchy -top hnt_msg_err_qualified
proc
flatten
memory_map
opt -fast
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w
hierarchy -top hnt_msg_err_qualified

# The unit's own beat output is left unmatched, so that only the qualified
# beat of the wrapper is compared. The unit's ports only repeat the wrapper's
# ports, so they need no cut points.
[match hnt_msg_err_qualified]
gold-nomatch beat
gate-nomatch beat
gold-nomatch msg_err.*_i
gate-nomatch msg_err.*_i
gold-nomatch msg_err.*_o
gate-nomatch msg_err.*_o

# Each wide output and register is one partition instead of one per bit.
[collect hnt_msg_err_qualified]
group msg_beat_o
group msg_meta_o
group msg_rx_o
group hdr_log_o
group hdr_log_type_o
group err_event_o
group err_advisory_o
group msg_err.out_dw_q*
group msg_err.cfg_q
group msg_err.cfg_new
group msg_err.out_rid

# Induction closes every partition in seconds but the one of the header log
# candidate, a priority mux over the error sources, on which it takes about
# five minutes. That partition goes straight to ABC, where dc2 merges the
# identical logic of both sides and PDR is left with a constant.
[strategy sat]
use sat
depth 5
noapply hnt_msg_err_qualified.msg_err.cand_hdr

[strategy pdr]
use sby
engine abc dc2; pdr
