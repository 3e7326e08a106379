[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16
timeout 780

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL hnt_pkg.sv hnt_tx_arb_drr.sv hnt_tx_arb_drr_progress_fv.sv --top hnt_tx_arb_drr_progress_fv
prep -top hnt_tx_arb_drr_progress_fv

[files]
../rtl/hnt_pkg.sv
../rtl/tx/hnt_tx_arb_drr.sv
hnt_tx_arb_drr_progress_fv.sv
