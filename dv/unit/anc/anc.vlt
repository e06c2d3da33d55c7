`verilator_config
// Keep one model of the RAM wrapper for the 288 Bloom replicas, to keep the build short
no_inline -module "mw_ram_1r1w"
