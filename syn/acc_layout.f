-f rtl/acc/acc.f
syn/tsk_acc_layout.sv
