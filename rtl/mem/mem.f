rtl/mem/mw_mem.v
