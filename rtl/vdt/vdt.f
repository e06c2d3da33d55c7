rtl/vdt/mw_vdt_egress.v
rtl/vdt/mw_vdt_mirror.v
rtl/vdt/mw_vdt.v
