rtl/pbf/mw_pbf_free.v
rtl/pbf/mw_pbf_wr.v
rtl/pbf/mw_pbf_rd.v
rtl/pbf/mw_pbf.v
