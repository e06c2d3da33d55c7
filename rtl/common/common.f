rtl/common/mw_ram_1rw.v
rtl/common/mw_ram_1r1w.v
rtl/common/mw_slot_ram.v
rtl/common/mw_fifo.v
rtl/common/mw_fifo_ram.v
rtl/common/mw_skid.v
rtl/common/mw_arb_rr.v
rtl/common/mw_crc.v
rtl/common/mw_ffs.v
rtl/common/macros/fakeram7_256x256.v
rtl/common/macros/fakeram7_2048x39.v
rtl/common/macros/fakeram7_64x256.v
rtl/common/macros/fakeram7_128x64.v
rtl/common/macros/fakeram7_256x32.v
rtl/common/macros/fakeregfile_128x64.v
rtl/common/macros/fakeregfile_64x64.v
rtl/common/macros/fakeregfile_32x46.v
