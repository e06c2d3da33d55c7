rtl/hcl/mw_hcl.v
