hnt_tx_req_pkg.sv
hnt_tx_req_align.sv
hnt_tx_req_split.sv
hnt_tx_req_wr.sv
hnt_tx_req_rd.sv
hnt_tx_req.sv
