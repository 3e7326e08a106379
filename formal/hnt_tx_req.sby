[tasks]
bmc contract
cover contract
order_bmc order
order_cover order

[options]
bmc: mode bmc
order_bmc: mode bmc
cover: mode cover
order_cover: mode cover
contract: depth 17
order: depth 17
timeout 780

[engines]
smtbmc bitwuzla

[script]
contract: read_slang -D SYNTHESIS -D FORMAL -F hnt_tx_req.files.f --top hnt_tx_req_fv
order: read_slang -D SYNTHESIS -D FORMAL -F hnt_tx_req.files.f --top hnt_tx_req_order_fv
contract: prep -top hnt_tx_req_fv
order: prep -top hnt_tx_req_order_fv
flatten
memory_map
opt -fast

[files]
hnt_tx_req.files.f
../rtl/hnt_pkg.sv
../rtl/tx/hnt_tx_arb_pkg.sv
../rtl/tx/hnt_tx_req_pkg.sv
../rtl/common/hnt_fifo.sv
../rtl/tx/hnt_tx_req_align.sv
../rtl/tx/hnt_tx_req_split.sv
../rtl/tx/hnt_tx_req_wr.sv
../rtl/tx/hnt_tx_req_rd.sv
../rtl/tx/hnt_tx_req.sv
../rtl/ctl/hnt_msg_err.sv
hnt_tx_stream_props.sv
hnt_tx_req_env_fv.sv
hnt_tx_req_fv.sv
hnt_tx_req_order_fv.sv
