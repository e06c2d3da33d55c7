rtl/vdt/mw_vdt_egress.v
rtl/vdt/mw_vdt.v
