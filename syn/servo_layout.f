-f rtl/servo/servo.f
syn/tsk_servo_layout.sv
