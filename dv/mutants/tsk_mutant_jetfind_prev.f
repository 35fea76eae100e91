+incdir+rtl/common
-f rtl/common/common.f
-f rtl/jetfind/jetfind.f
dv/mutants/tsk_mutant_jetfind_prev.sv
