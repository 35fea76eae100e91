+incdir+rtl/common
-f rtl/common/common.f
dv/formal/tsk_secded_formal.sv
dv/formal/tsk_secded_props.sv
dv/formal/tsk_tmr_props.sv
dv/unit/upset/tb_upset.sv
