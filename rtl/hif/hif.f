rtl/hif/mw_hif.v
