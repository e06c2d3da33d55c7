rtl/ver/mw_ver.v
