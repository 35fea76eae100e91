+incdir+rtl/common
-f rtl/common/common.f
-f rtl/xchg/xchg.f
dv/unit/xchg/tb_xchg.sv
dv/formal/tsk_xchg_ref_pkg.sv
dv/formal/tsk_formal_xchg_history.sv
dv/formal/tsk_xchg_props.sv
