rtl/anc/mw_anc.v
