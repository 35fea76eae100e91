rtl/jettime/tsk_jettime_pkg.sv
rtl/jettime/tsk_jettime_mom_add.sv
rtl/jettime/tsk_jettime_div.sv
rtl/jettime/tsk_jettime_sqrt.sv
rtl/jettime/tsk_jettime_calc.sv
rtl/jettime/tsk_jettime_strip.sv
rtl/jettime/tsk_jettime_eta.sv
rtl/jettime/tsk_jettime_seeds.sv
rtl/jettime/tsk_jettime_lane.sv
rtl/jettime/tsk_jettime_edge.sv
rtl/jettime/tsk_jettime.sv
