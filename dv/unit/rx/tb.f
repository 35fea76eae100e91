+incdir+rtl/common
-f rtl/common/common.f
-f rtl/rx/rx.f
dv/unit/rx/tb_rx.sv
dv/formal/tsk_formal_counter.sv
dv/formal/tsk_rx_props.sv
