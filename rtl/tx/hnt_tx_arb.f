hnt_tx_arb_pkg.sv
hnt_tx_arb_queue.sv
hnt_tx_arb_credit.sv
hnt_tx_arb_drr.sv
hnt_tx_arb_pack.sv
hnt_tx_arb_out.sv
hnt_tx_arb_drain.sv
hnt_tx_arb.sv
