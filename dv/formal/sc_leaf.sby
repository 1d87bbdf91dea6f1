[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 48
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
bmc: smtbmc yices
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D BNG_NO_ASSERT rtl/bng_pkg.sv rtl/bng_sc_reduce_path.sv rtl/bng_sc_reduce.sv rtl/bng_sc_order.sv rtl/bng_sc_leaf.sv dv/formal/bng_fv_list_model.sv dv/formal/fv_sc_leaf.sv --top fv_sc_leaf
prep -flatten -top fv_sc_leaf
splitcells
opt_clean

[files]
rtl rtl
dv/formal dv/formal
