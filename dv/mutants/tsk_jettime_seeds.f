+incdir+rtl/common
-f rtl/common/common.f
-f rtl/jettime/jettime.f
