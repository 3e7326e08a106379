-F ../../../rtl/common/hnt_common.f
-F ../../../rtl/tag/hnt_tag_cpl.f
tb_hnt_tag_cpl.sv
../../../formal/hnt_tag_table_props.sv
../../../formal/hnt_tag_table_bind.sv
