rtl/hif/mw_hif_moderate.v
rtl/hif/mw_hif_fetch.v
rtl/hif/mw_hif_mirror.v
rtl/hif/mw_hif.v
