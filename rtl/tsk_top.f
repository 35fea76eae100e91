+incdir+rtl/common
-f rtl/common/common.f
-f rtl/ctrl/ctrl.f
-f rtl/xchg/xchg.f
-f rtl/rx/rx.f
-f rtl/tcorr/tcorr.f
-f rtl/weight/weight.f
-f rtl/acc/acc.f
-f rtl/jetfind/jetfind.f
-f rtl/sort_out/sort.f
-f rtl/sort_out/out.f
-f rtl/jettime/jettime.f
-f rtl/classify/classify.f
-f rtl/monitor/monitor.f
-f rtl/servo/servo.f
rtl/top/tsk_top.sv
