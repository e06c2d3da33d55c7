// Force points on mw_csr's table write bus, so the harness can load tables without AXI4-Lite
`verilator_config
forceable -module "mw_top" -var "csr_tbl_valid"
forceable -module "mw_top" -var "csr_tbl_id"
forceable -module "mw_top" -var "csr_tbl_bank"
forceable -module "mw_top" -var "csr_tbl_addr"
forceable -module "mw_top" -var "csr_tbl_data"
