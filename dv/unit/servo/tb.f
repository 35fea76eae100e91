+incdir+rtl/common
-f rtl/common/common.f
-f rtl/macros_sim.f
-f rtl/servo/servo.f
dv/unit/servo/tb_servo.sv
dv/formal/tsk_servo_ctrl_props.sv
