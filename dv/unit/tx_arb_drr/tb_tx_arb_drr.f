../../../rtl/hnt_pkg.sv
../../../rtl/tx/hnt_tx_arb_drr.sv
tb_hnt_tx_arb_drr.sv
