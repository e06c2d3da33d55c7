rtl/pbf/mw_pbf.v
