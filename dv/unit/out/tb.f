+incdir+rtl/common
-f rtl/common/common.f
-f rtl/macros_sim.f
-f rtl/sort_out/out.f
dv/unit/out/tb_out_harness.sv
dv/unit/out/tb_out.sv
dv/formal/tsk_formal_counter.sv
dv/formal/tsk_out_props.sv
