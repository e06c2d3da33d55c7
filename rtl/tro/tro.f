+incdir+rtl/tro
rtl/tro/mw_tro_alloc.v
rtl/tro/mw_tro_order.v
rtl/tro/mw_tro_held.v
rtl/tro/mw_tro_drain.v
rtl/tro/mw_tro_scan.v
rtl/tro/mw_tro_move.v
rtl/tro/mw_tro_rij.v
rtl/tro/mw_tro_pipe.v
rtl/tro/mw_tro_decide.v
rtl/tro/mw_tro_pend.v
rtl/tro/mw_tro_defer.v
rtl/tro/mw_tro.v
