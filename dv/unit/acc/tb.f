+incdir+rtl/common
-f rtl/common/common.f
-f rtl/macros_sim.f
-f rtl/acc/acc.f
dv/unit/acc/tb_acc.sv
dv/formal/tsk_formal_counter.sv
dv/formal/tsk_acc_props.sv
