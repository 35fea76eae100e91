+incdir+rtl/common
-f rtl/common/common.f
-f rtl/jetfind/jetfind.f
