+incdir+rtl/rul
rtl/rul/mw_rul_work.v
rtl/rul/mw_rul_mod.v
rtl/rul/mw_rul_shared.v
rtl/rul/mw_rul_wb.v
rtl/rul/mw_rul_result.v
rtl/rul/mw_rul.v
