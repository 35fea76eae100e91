+incdir+rtl/common
-f rtl/common/common.f
-f rtl/macros_sim.f
-f rtl/classify/classify.f
dv/unit/classify/tb_classify.sv
