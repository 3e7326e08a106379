hnt_pkg.sv
hnt_tx_arb_pkg.sv
hnt_fifo.sv
hnt_skid.sv
hnt_ram_1r1w.sv
hnt_tx_arb_queue.sv
hnt_tx_arb_credit.sv
hnt_tx_arb_pack.sv
hnt_tx_arb_out.sv
hnt_tx_arb_drain.sv
hnt_tx_arb_drr_free_fv.sv
hnt_tx_arb.sv
hnt_tx_stream_props.sv
hnt_tx_arb_fv.sv
