+incdir+rtl/include
-f rtl/common/common.f
-f rtl/prs/prs.f
-f rtl/hcl/hcl.f
-f rtl/flw/flw.f
-f rtl/mem/mem.f
-f rtl/tro/tro.f
-f rtl/pbf/pbf.f
-f rtl/anc/anc.f
-f rtl/ver/ver.f
-f rtl/rul/rul.f
-f rtl/vdt/vdt.f
-f rtl/hif/hif.f
-f rtl/csr/csr.f
rtl/top/mw_top.v
