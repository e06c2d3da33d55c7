rtl/tro/mw_tro.v
