rtl/rx/tsk_rx_pkg.sv
rtl/rx/tsk_rx_lane.sv
rtl/rx/tsk_rx_vtx.sv
rtl/rx/tsk_rx.sv
