+incdir+rtl/common
-f rtl/common/common.f
-f rtl/rx/rx.f
