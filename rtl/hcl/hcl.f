rtl/hcl/mw_hcl_first.v
rtl/hcl/mw_hcl_list.v
rtl/hcl/mw_hcl_search.v
rtl/hcl/mw_hcl_group.v
rtl/hcl/mw_hcl_merge.v
rtl/hcl/mw_hcl.v
