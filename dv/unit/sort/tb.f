+incdir+rtl/common
-f rtl/common/common.f
-f rtl/sort_out/sort.f
dv/unit/sort/tb_sort.sv
