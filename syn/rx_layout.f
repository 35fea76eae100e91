-f rtl/rx/rx.f
syn/tsk_rx_layout.sv
