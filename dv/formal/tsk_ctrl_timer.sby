[tasks]
main
at_sync

[options]
mode prove
depth 40

[engines]
smtbmc yices

[script]
main: read_slang -D SYNTHESIS -D NO_COMMAND_AT_SYNC --top tsk_ctrl_timer_formal -I . \
main:   tsk_pkg.sv tsk_ctrl_pkg.sv tsk_tmr_reg.sv tsk_ctrl_timer.sv \
main:   tsk_formal_counter.sv tsk_ctrl_timer_formal.sv
at_sync: read_slang -D SYNTHESIS --top tsk_ctrl_timer_formal -I . \
at_sync:   tsk_pkg.sv tsk_ctrl_pkg.sv tsk_tmr_reg.sv tsk_ctrl_timer.sv \
at_sync:   tsk_formal_counter.sv tsk_ctrl_timer_formal.sv
prep -top tsk_ctrl_timer_formal

[files]
../../rtl/common/tsk_assert.svh
../../rtl/common/tsk_pkg.sv
../../rtl/ctrl/tsk_ctrl_pkg.sv
../../rtl/common/tsk_tmr_reg.sv
../../rtl/ctrl/tsk_ctrl_timer.sv
tsk_formal_counter.sv
tsk_ctrl_timer_formal.sv
