# Proofs of ordering, ownership and progress at small sizes (make formal)
[tasks]
fifo
fifo_ram
arb
inflight
pbf_walk
pbf_free
pbf_free_cover
tro_drain
tro_alloc
flw_bucket
flw_park

[options]
fifo: mode prove
fifo_ram: mode prove
arb: mode prove
pbf_walk: mode prove
inflight: mode prove
inflight: depth 4
pbf_free: mode bmc
pbf_free: depth 20
pbf_free_cover: mode cover
pbf_free_cover: depth 20
tro_drain: mode prove
tro_drain: depth 4
tro_alloc: mode prove
flw_bucket: mode prove
flw_bucket: depth 3
flw_park: mode bmc
flw_park: depth 15

[engines]
fifo: abc pdr
fifo_ram: abc pdr
arb: abc pdr
pbf_walk: abc pdr
inflight: smtbmc yices
pbf_free: abc bmc3
pbf_free_cover: smtbmc yices
tro_drain: smtbmc yices
tro_alloc: abc pdr
flw_bucket: smtbmc yices
flw_park: abc bmc3

[script]
fifo: read_verilog -sv mw_fifo.v mw_fifo_props.sv
fifo: chparam -set USE_RAM 0 -set DEPTH 4 -set CNT_W 3 mw_fifo_props
fifo: prep -top mw_fifo_props
fifo_ram: read_verilog -sv mw_ram_1r1w.v mw_fifo_ram.v mw_fifo_props.sv
fifo_ram: chparam -set USE_RAM 1 -set DEPTH 8 -set ADDR_W 3 -set CNT_W 4 mw_fifo_props
fifo_ram: prep -top mw_fifo_props
arb: read_verilog -sv mw_arb_rr.v mw_arb_rr_props.sv
arb: prep -top mw_arb_rr_props
inflight: read_slang mw_ffs.v mw_flw_inflight.v mw_flw_inflight_props.sv --top mw_flw_inflight_props -G SLOTS=64 -G ENTRIES=4
inflight: prep -top mw_flw_inflight_props
pbf_walk: read_slang -I . mw_ram_1r1w.v mw_arb_rr.v mw_fifo_ram.v mw_pbf_free.v mw_pbf_walk_props.sv --top mw_pbf_walk_props
pbf_walk: prep -top mw_pbf_walk_props
pbf_free: read_slang -I . mw_ram_1r1w.v mw_arb_rr.v mw_fifo_ram.v mw_pbf_free.v mw_pbf_free_props.sv --top mw_pbf_free_props
pbf_free_cover: read_slang -I . mw_ram_1r1w.v mw_arb_rr.v mw_fifo_ram.v mw_pbf_free.v mw_pbf_free_props.sv --top mw_pbf_free_props
pbf_free: prep -top mw_pbf_free_props
pbf_free_cover: prep -top mw_pbf_free_props
tro_drain: read_slang -I . mw_tro_drain.v mw_tro_drain_props.sv --top mw_tro_drain_props
tro_drain: prep -top mw_tro_drain_props
tro_alloc: read_slang mw_ram_1r1w.v mw_fifo_ram.v mw_tro_alloc.v mw_tro_alloc_props.sv --top mw_tro_alloc_props
tro_alloc: prep -top mw_tro_alloc_props
flw_bucket: read_slang -I . mw_ffs.v mw_arb_rr.v mw_fifo.v mw_ram_1r1w.v mw_flw_sched.v mw_flw_read.v mw_flw_visit.v mw_flw_reloc.v mw_flw_dir.v mw_flw_fill.v mw_flw_write.v mw_flw_alloc.v mw_flw_miss.v mw_flw_miss_props.sv --top mw_flw_miss_props
flw_bucket: prep -top mw_flw_miss_props
flw_park: read_slang -I . mw_ffs.v mw_arb_rr.v mw_ram_1r1w.v mw_fifo_ram.v mw_flw_park.v mw_flw_park_props.sv --top mw_flw_park_props
flw_park: prep -top mw_flw_park_props

[files]
fifo: ../../rtl/common/mw_fifo.v
fifo: mw_fifo_props.sv
fifo_ram: mw_fifo_props.sv
fifo_ram: ../../rtl/common/mw_ram_1r1w.v
pbf_walk: ../../rtl/common/mw_ram_1r1w.v
pbf_free: ../../rtl/common/mw_ram_1r1w.v
pbf_free_cover: ../../rtl/common/mw_ram_1r1w.v
fifo_ram: ../../rtl/common/mw_fifo_ram.v
pbf_walk: ../../rtl/common/mw_fifo_ram.v
pbf_free: ../../rtl/common/mw_fifo_ram.v
pbf_free_cover: ../../rtl/common/mw_fifo_ram.v
arb: ../../rtl/common/mw_arb_rr.v
pbf_walk: ../../rtl/common/mw_arb_rr.v
pbf_free: ../../rtl/common/mw_arb_rr.v
pbf_free_cover: ../../rtl/common/mw_arb_rr.v
arb: mw_arb_rr_props.sv
inflight: ../../rtl/common/mw_ffs.v
inflight: ../../rtl/flw/mw_flw_inflight.v
inflight: mw_flw_inflight_props.sv
pbf_walk: ../../rtl/include/mw_stream.vh
pbf_free: ../../rtl/include/mw_stream.vh
pbf_free_cover: ../../rtl/include/mw_stream.vh
pbf_walk: ../../rtl/pbf/mw_pbf_free.v
pbf_free: ../../rtl/pbf/mw_pbf_free.v
pbf_free_cover: ../../rtl/pbf/mw_pbf_free.v
pbf_walk: mw_pbf_walk_props.sv
pbf_free: mw_pbf_free_props.sv
pbf_free_cover: mw_pbf_free_props.sv
tro_drain: ../../rtl/include/mw_stream.vh
tro_drain: ../../rtl/tro/mw_tro_drain.v
tro_drain: mw_tro_drain_props.sv
tro_alloc: ../../rtl/common/mw_ram_1r1w.v
tro_alloc: ../../rtl/common/mw_fifo_ram.v
tro_alloc: ../../rtl/tro/mw_tro_alloc.v
tro_alloc: mw_tro_alloc_props.sv
flw_bucket: ../../rtl/include/mw_stream.vh
flw_bucket: ../../rtl/include/mw_ctx.vh
flw_bucket: ../../rtl/include/mw_mem_if.vh
flw_bucket: ../../rtl/include/mw_flw_defs.vh
flw_bucket: ../../rtl/common/mw_ffs.v
flw_bucket: ../../rtl/common/mw_arb_rr.v
flw_bucket: ../../rtl/common/mw_fifo.v
flw_bucket: ../../rtl/common/mw_ram_1r1w.v
flw_bucket: ../../rtl/flw/mw_flw_sched.v
flw_bucket: ../../rtl/flw/mw_flw_read.v
flw_bucket: ../../rtl/flw/mw_flw_visit.v
flw_bucket: ../../rtl/flw/mw_flw_reloc.v
flw_bucket: ../../rtl/flw/mw_flw_dir.v
flw_bucket: ../../rtl/flw/mw_flw_fill.v
flw_bucket: ../../rtl/flw/mw_flw_write.v
flw_bucket: ../../rtl/flw/mw_flw_alloc.v
flw_bucket: ../../rtl/flw/mw_flw_miss.v
flw_bucket: mw_flw_miss_props.sv
flw_park: ../../rtl/include/mw_stream.vh
flw_park: ../../rtl/common/mw_ffs.v
flw_park: ../../rtl/common/mw_arb_rr.v
flw_park: ../../rtl/common/mw_ram_1r1w.v
flw_park: ../../rtl/common/mw_fifo_ram.v
flw_park: ../../rtl/flw/mw_flw_park.v
flw_park: mw_flw_park_props.sv
