[tasks]
copy0
copy1
copy2

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top tsk_tmr_formal -I . tsk_pkg.sv tsk_tmr_reg.sv tsk_tmr_formal.sv
prep -top tsk_tmr_formal
flatten
memory_map
opt_clean
copy0: cutpoint c:*u_dut.copy_q?0?
copy1: cutpoint c:*u_dut.copy_q?1?
copy2: cutpoint c:*u_dut.copy_q?2?

[files]
../../rtl/common/tsk_assert.svh
../../rtl/common/tsk_pkg.sv
../../rtl/common/tsk_tmr_reg.sv
tsk_tmr_formal.sv
