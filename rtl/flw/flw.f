rtl/flw/mw_flw.v
