rtl/flw/mw_flw_ways.v
rtl/flw/mw_flw_inflight.v
rtl/flw/mw_flw_dir.v
rtl/flw/mw_flw_fill.v
rtl/flw/mw_flw_write.v
rtl/flw/mw_flw_read.v
rtl/flw/mw_flw_visit.v
rtl/flw/mw_flw_sched.v
rtl/flw/mw_flw_reloc.v
rtl/flw/mw_flw_decision.v
rtl/flw/mw_flw_alloc.v
rtl/flw/mw_flw_miss.v
rtl/flw/mw_flw_flush.v
rtl/flw/mw_flw_age.v
rtl/flw/mw_flw_park.v
rtl/flw/mw_flw_lookup.v
rtl/flw/mw_flw_out.v
rtl/flw/mw_flw.v
