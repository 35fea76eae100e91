rtl/ctrl/tsk_ctrl_pkg.sv
rtl/ctrl/tsk_ctrl_timer.sv
rtl/ctrl/tsk_ctrl_snap.sv
rtl/ctrl/tsk_ctrl_cfg.sv
rtl/ctrl/tsk_ctrl_regs.sv
rtl/ctrl/tsk_ctrl_apb.sv
rtl/ctrl/tsk_ctrl_upset.sv
rtl/ctrl/tsk_ctrl.sv
