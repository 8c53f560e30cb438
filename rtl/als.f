+incdir+rtl/include
-f rtl/common/common.f
-f rtl/csr/csr.f
-f rtl/eq/eq.f
-f rtl/itr/itr.f
-f rtl/frm/frm.f
-f rtl/det/det.f
-f rtl/out/out.f
-f rtl/nnp/nnp.f
-f rtl/top/top.f
