rtl/prs/mw_prs.v
