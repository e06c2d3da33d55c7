rtl/csr/mw_csr_count.v
rtl/csr/mw_csr.v
