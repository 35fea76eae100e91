[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top tsk_servo_ctrl_formal -I . \
  tsk_pkg.sv tsk_tmr_reg.sv tsk_servo_pkg.sv tsk_servo_ctrl.sv tsk_servo_ctrl_formal.sv
prep -top tsk_servo_ctrl_formal

[files]
../../rtl/common/tsk_assert.svh
../../rtl/common/tsk_pkg.sv
../../rtl/common/tsk_tmr_reg.sv
../../rtl/servo/tsk_servo_pkg.sv
../../rtl/servo/tsk_servo_ctrl.sv
tsk_servo_ctrl_formal.sv
