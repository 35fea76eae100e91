rtl/acc/tsk_acc_lane.sv
rtl/acc/tsk_acc.sv
