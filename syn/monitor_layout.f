-f rtl/monitor/monitor.f
syn/tsk_monitor_layout.sv
