[tasks]
tower5
tower10

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
tower5: read_slang -D SYNTHESIS -G Tower=5 --top tsk_acc_formal -I . \
tower5:   tsk_pkg.sv tsk_acc_lane.sv tsk_formal_counter.sv tsk_acc_formal.sv
tower10: read_slang -D SYNTHESIS -G Tower=10 --top tsk_acc_formal -I . \
tower10:   tsk_pkg.sv tsk_acc_lane.sv tsk_formal_counter.sv tsk_acc_formal.sv
prep -top tsk_acc_formal

[files]
../../rtl/common/tsk_assert.svh
../../rtl/common/tsk_pkg.sv
../../rtl/acc/tsk_acc_lane.sv
tsk_formal_counter.sv
tsk_acc_formal.sv
