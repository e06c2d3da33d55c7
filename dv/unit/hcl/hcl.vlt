`verilator_config
// One model of the RAM wrapper and of the search for the 640 boundary RAMs, to keep the build short
no_inline -module "mw_ram_1r1w"
no_inline -module "mw_hcl_search"
