rtl/vdt/mw_vdt.v
