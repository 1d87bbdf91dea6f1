# ============================================================================
# crc_queue.sby : CRC leaf queue depth under two leaf spacings
# ============================================================================

# Tasks contract and fill keep the leaves at the required spacing, walk and
# walk_fill at the spacing that crc_walk proves. The fill tasks cover the
# largest queue and the widest waiting leaf that each spacing allows.

[tasks]
contract
walk
fill
walk_fill

[options]
contract: mode prove
contract: depth 4
walk: mode prove
walk: depth 4
fill: mode cover
fill: depth 24
walk_fill: mode cover
walk_fill: depth 32

[engines]
contract: smtbmc yices
walk: smtbmc yices
fill: smtbmc yices
walk_fill: smtbmc yices

[script]
walk: read_slang -D BNG_FORMAL -D BNG_NO_ASSERT -D BNG_FV_WALK_SPACING -I dv/formal rtl/bng_pkg.sv rtl/bng_tables_pkg.sv rtl/bng_crc_tables_pkg.sv rtl/bng_crc_pkg.sv rtl/bng_fifo.sv rtl/bng_crc_queue.sv dv/formal/bng_fv_crc_walk.sv dv/formal/fv_crc_queue.sv --top fv_crc_queue
walk_fill: read_slang -D BNG_FORMAL -D BNG_NO_ASSERT -D BNG_FV_WALK_SPACING -I dv/formal rtl/bng_pkg.sv rtl/bng_tables_pkg.sv rtl/bng_crc_tables_pkg.sv rtl/bng_crc_pkg.sv rtl/bng_fifo.sv rtl/bng_crc_queue.sv dv/formal/bng_fv_crc_walk.sv dv/formal/fv_crc_queue.sv --top fv_crc_queue
contract: read_slang -D BNG_FORMAL -D BNG_NO_ASSERT -I dv/formal rtl/bng_pkg.sv rtl/bng_tables_pkg.sv rtl/bng_crc_tables_pkg.sv rtl/bng_crc_pkg.sv rtl/bng_fifo.sv rtl/bng_crc_queue.sv dv/formal/fv_crc_queue.sv --top fv_crc_queue
fill: read_slang -D BNG_FORMAL -D BNG_NO_ASSERT -I dv/formal rtl/bng_pkg.sv rtl/bng_tables_pkg.sv rtl/bng_crc_tables_pkg.sv rtl/bng_crc_pkg.sv rtl/bng_fifo.sv rtl/bng_crc_queue.sv dv/formal/fv_crc_queue.sv --top fv_crc_queue
prep -flatten -top fv_crc_queue
splitcells
opt_clean

[files]
rtl rtl
dv/formal dv/formal
