rtl/prs/mw_prs_first.v
rtl/prs/mw_prs_ext.v
rtl/prs/mw_prs_parse.v
rtl/prs/mw_prs.v
