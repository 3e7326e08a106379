hnt_pkg.sv
hnt_tx_arb_pkg.sv
hnt_tx_req_pkg.sv
hnt_fifo.sv
hnt_tx_req_align.sv
hnt_tx_req_split.sv
hnt_tx_req_wr.sv
hnt_tx_req_rd.sv
hnt_tx_req.sv
hnt_msg_err.sv
hnt_tx_stream_props.sv
hnt_tx_req_env_fv.sv
hnt_tx_req_fv.sv
hnt_tx_req_order_fv.sv
