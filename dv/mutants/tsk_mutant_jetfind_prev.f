+incdir+rtl/common
-f rtl/common/common.f
-f rtl/rx/rx.f
-f rtl/jetfind/jetfind.f
-f rtl/sort_out/sort.f
dv/mutants/tsk_mutant_jetfind_prev.sv
