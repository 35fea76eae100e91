-f rtl/monitor/monitor.f
syn/tsk_mon_spy_layout.sv
