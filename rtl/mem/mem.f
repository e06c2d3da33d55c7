rtl/mem/mw_mem_rdq.v
rtl/mem/mw_mem_wtab.v
rtl/mem/mw_mem.v
