# Cast of the message length constant 5 to TlpDwW - 1 bits instead of
# TlpDwW + 1. The value fits either width, so both sides should elaborate to
# the same logic. Run from the mutant's copy, where gold/ holds the unchanged
# sources, and every register starts from its reset value, taken by
# simulating the reset.

[gold]
plugin -i slang
read_slang -D SYNTHESIS --top hnt_msg_err gold/rtl/hnt_pkg.sv gold/rtl/ctl/hnt_msg_err.sv
hierarchy -top hnt_msg_err
proc
memory_map
opt -fast
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w
hierarchy -top hnt_msg_err

[gate]
plugin -i slang
read_slang -D SYNTHESIS --top hnt_msg_err rtl/hnt_pkg.sv rtl/ctl/hnt_msg_err.sv
hierarchy -top hnt_msg_err
proc
memory_map
opt -fast
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w
hierarchy -top hnt_msg_err

# The partition step needs the memories mapped to registers. All matched nets
# form one partition, since the two sides should fold to the same logic.
[collect hnt_msg_err]
group *

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
