+incdir+rtl/common
-f rtl/common/common.f
-f rtl/macros_sim.f
-f rtl/weight/weight.f
dv/unit/weight/tb_weight.sv
