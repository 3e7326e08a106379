[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 8
timeout 780

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL hnt_pkg.sv hnt_append.sv hnt_append_props.sv hnt_append_fv.sv --top hnt_append_fv
prep -top hnt_append_fv
flatten
setundef -zero -init
opt -fast

[files]
../rtl/hnt_pkg.sv
../rtl/rx/hnt_append.sv
hnt_append_props.sv
hnt_append_fv.sv
