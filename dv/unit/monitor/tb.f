+incdir+rtl/common
-f rtl/common/common.f
-f rtl/macros_sim.f
-f rtl/monitor/monitor.f
dv/unit/monitor/tb_monitor.sv
