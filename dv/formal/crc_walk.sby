# ============================================================================
# crc_walk.sby : leaf spacing of the walk and CRC queue margin
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D BNG_FORMAL -D BNG_NO_ASSERT -I dv/formal rtl/bng_pkg.sv rtl/bng_tables_pkg.sv rtl/bng_crc_tables_pkg.sv rtl/bng_crc_pkg.sv rtl/bng_fifo.sv rtl/bng_crc_table.sv rtl/bng_crc_queue.sv rtl/bng_sc_reduce_path.sv rtl/bng_sc_reduce.sv rtl/bng_sc_order.sv rtl/bng_sc_leaf.sv rtl/bng_sc_ctrl.sv dv/formal/bng_fv_crc_walk.sv dv/formal/bng_fv_list_model.sv dv/formal/fv_crc_walk.sv --top fv_crc_walk
prep -flatten -top fv_crc_walk
splitcells
opt_clean

[files]
rtl rtl
dv/formal dv/formal
