# Reset value of tlp_left_q, which is loaded at the first beat of each
# completion TLP before it is read. The former is wrapped so that the beat
# and meta outputs count only while cpl_valid_o is high and the error event
# only while its valid is high, as the Cpl queue and the error collector read
# them. Every other output is compared in every cycle. Run from the mutant's
# copy, where gold/ holds the unchanged sources, and every register starts
# from its reset value, taken by simulating the reset.

[gold]
plugin -i slang
read_slang -D SYNTHESIS --top hnt_completer_form_qualified gold/rtl/hnt_pkg.sv gold/rtl/rx/hnt_completer_pkg.sv gold/rtl/rx/hnt_completer_form.sv gold/dv/mutants/hnt_completer_form_qualified.sv
hierarchy -top hnt_completer_form_qualified
proc
flatten
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w
hierarchy -top hnt_completer_form_qualified

[gate]
plugin -i slang
read_slang -D SYNTHESIS --top hnt_completer_form_qualified rtl/hnt_pkg.sv rtl/rx/hnt_completer_pkg.sv rtl/rx/hnt_completer_form.sv dv/mutants/hnt_completer_form_qualified.sv
hierarchy -top hnt_completer_form_qualified
proc
flatten
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w
hierarchy -top hnt_completer_form_qualified

# The count, the flag that guards it and every net that reads it stay inside
# one partition, so the proof sees the guard instead of free cut points. The
# former's own beat, meta and error outputs are left unmatched, so that only
# the qualified outputs of the wrapper are compared.
[match hnt_completer_form_qualified]
gold-nomatch form.tlp_left_q
gate-nomatch form.tlp_left_q
gold-nomatch form.in_tlp_q
gate-nomatch form.in_tlp_q
gold-nomatch form.sop
gate-nomatch form.sop
gold-nomatch form.need_two_cont
gate-nomatch form.need_two_cont
gold-nomatch beat
gate-nomatch beat
gold-nomatch meta
gate-nomatch meta
gold-nomatch err
gate-nomatch err
gold-nomatch form.cpl_beat_o
gate-nomatch form.cpl_beat_o
gold-nomatch form.cpl_meta_o
gate-nomatch form.cpl_meta_o
gold-nomatch form.err_o
gate-nomatch form.err_o

# The former's input ports only repeat the wrapper's inputs, and the data
# merge is combinational, so they need no cut points. Each wide output is
# proved as one partition instead of one per bit.
gold-nomatch form.*_i
gate-nomatch form.*_i
gold-nomatch form.merged
gate-nomatch form.merged
gold-nomatch form.lower_raw
gate-nomatch form.lower_raw
gold-nomatch form.lower_rot
gate-nomatch form.lower_rot
gold-nomatch form.upper_raw
gate-nomatch form.upper_raw
gold-nomatch form.upper_rot
gate-nomatch form.upper_rot
gold-nomatch form.hdr
gate-nomatch form.hdr

[collect hnt_completer_form_qualified]
group cpl_beat_o
group cpl_meta_o
group err_o

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
