rtl/rul/mw_rul.v
