rtl/ver/mw_ver_ring.v
rtl/ver/mw_ver_pick.v
rtl/ver/mw_ver_extract.v
rtl/ver/mw_ver_queue.v
rtl/ver/mw_ver_root.v
rtl/ver/mw_ver_lane.v
rtl/ver/mw_ver.v
