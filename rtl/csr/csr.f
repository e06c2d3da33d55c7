rtl/csr/mw_csr.v
