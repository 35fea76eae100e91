+incdir+rtl/common
-f rtl/common/common.f
-f rtl/macros_sim.f
-f rtl/monitor/monitor.f
rtl/rx/tsk_rx_pkg.sv
rtl/rx/tsk_rx_vtx.sv
dv/mutants/tsk_mutant_spy_vtx.sv
