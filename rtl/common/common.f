rtl/common/mw_ram_1rw.v
rtl/common/mw_ram_1r1w.v
rtl/common/mw_slot_ram.v
rtl/common/mw_fifo.v
rtl/common/mw_fifo_ram.v
rtl/common/mw_skid.v
rtl/common/mw_arb_rr.v
rtl/common/mw_crc.v
rtl/common/mw_ffs.v
