rtl/monitor/tsk_mon_increment.sv
rtl/monitor/tsk_mon_servo_count.sv
rtl/monitor/tsk_mon_hist_slice.sv
rtl/monitor/tsk_mon_hist.sv
rtl/monitor/tsk_mon_spy.sv
rtl/monitor/tsk_monitor.sv
