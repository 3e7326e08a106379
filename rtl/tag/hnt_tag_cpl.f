hnt_cpl_pkg.sv
hnt_tag_table.sv
hnt_cpl_check.sv
hnt_cpl_space.sv
hnt_cpl_lines.sv
hnt_cpl_store.sv
hnt_cpl_reader.sv
hnt_cpl_log.sv
hnt_tag_cpl.sv
