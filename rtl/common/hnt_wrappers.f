hnt_ram_1p.sv
hnt_ram_1r1w.sv
hnt_rst_sync.sv
hnt_fifo.sv
hnt_skid.sv
