-f rtl/jettime/jettime.f
syn/tsk_jettime_seeds_layout.sv
