+incdir+rtl/anc
rtl/anc/mw_anc_fetch.v
rtl/anc/mw_anc_align.v
rtl/anc/mw_anc_seq.v
rtl/anc/mw_anc_hash.v
rtl/anc/mw_anc_probe.v
rtl/anc/mw_anc_bloom.v
rtl/anc/mw_anc.v
