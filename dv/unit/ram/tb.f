+incdir+rtl/common
-f rtl/common/common.f
-f rtl/macros_sim.f
dv/unit/ram/tb_ram.sv
