[tasks]
stage1
stage2
stage3
cover

[options]
~cover: mode bmc
cover: mode cover
stage1: depth 9
stage2: depth 8
stage3: depth 8
cover: depth 9
timeout 780

[engines]
smtbmc bitwuzla

[script]
stage1: read_slang -D SYNTHESIS -D FORMAL -F hnt_tx_arb.files.f --top hnt_tx_arb_fv -G Stage=1
stage2: read_slang -D SYNTHESIS -D FORMAL -F hnt_tx_arb.files.f --top hnt_tx_arb_fv -G Stage=2
stage3: read_slang -D SYNTHESIS -D FORMAL -F hnt_tx_arb.files.f --top hnt_tx_arb_fv -G Stage=3
cover: read_slang -D SYNTHESIS -D FORMAL -F hnt_tx_arb.files.f --top hnt_tx_arb_fv -G Stage=3
prep -top hnt_tx_arb_fv
memory_map
opt -fast

[files]
hnt_tx_arb.files.f
../rtl/hnt_pkg.sv
../rtl/tx/hnt_tx_arb_pkg.sv
../rtl/tx/hnt_tx_arb_queue.sv
../rtl/tx/hnt_tx_arb_credit.sv
../rtl/tx/hnt_tx_arb_pack.sv
../rtl/tx/hnt_tx_arb_out.sv
../rtl/tx/hnt_tx_arb_drain.sv
../rtl/tx/hnt_tx_arb.sv
../rtl/common/hnt_fifo.sv
../rtl/common/hnt_skid.sv
../rtl/common/hnt_ram_1r1w.sv
hnt_tx_arb_drr_free_fv.sv
hnt_tx_stream_props.sv
hnt_tx_arb_fv.sv
