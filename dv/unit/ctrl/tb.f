+incdir+rtl/common
+incdir+dv/unit/ctrl
-f rtl/common/common.f
-f rtl/ctrl/ctrl.f
dv/unit/ctrl/tb_ctrl_ref_pkg.sv
dv/unit/ctrl/tb_ctrl_bench.sv
dv/unit/ctrl/tb_ctrl.sv
dv/formal/tsk_formal_counter.sv
dv/formal/tsk_ctrl_timer_props.sv
