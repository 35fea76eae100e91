+incdir+rtl/common
-f rtl/common/common.f
-f rtl/macros_sim.f
-f rtl/jettime/jettime.f
dv/unit/jettime/tb_jettime.sv
