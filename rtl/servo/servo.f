rtl/servo/tsk_servo_pkg.sv
rtl/servo/tsk_servo_pass.sv
rtl/servo/tsk_servo_ctrl.sv
rtl/servo/tsk_servo.sv
