rtl/common/tsk_pkg.sv
-f rtl/macros_sim.f
dv/gates/tb_gates.sv
