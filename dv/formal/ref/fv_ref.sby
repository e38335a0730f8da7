[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 42

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top fv_ref -I . ard_ref.v ard_ref_bound_sva.sv fv_ref.sv
prep -top fv_ref

[files]
../../../rtl/include/ard_defs.vh
../../../rtl/ref/ard_ref.v
../../sva/ard_ref_bound_sva.sv
fv_ref.sv
