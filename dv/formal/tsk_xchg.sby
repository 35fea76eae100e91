[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top tsk_xchg_formal -I . \
  tsk_pkg.sv tsk_tmr_reg.sv tsk_xchg_pkg.sv tsk_xchg.sv tsk_xchg_ref_pkg.sv tsk_formal_xchg_history.sv \
  tsk_xchg_formal.sv
prep -top tsk_xchg_formal

[files]
../../rtl/common/tsk_assert.svh
../../rtl/common/tsk_pkg.sv
../../rtl/common/tsk_tmr_reg.sv
../../rtl/xchg/tsk_xchg_pkg.sv
../../rtl/xchg/tsk_xchg.sv
tsk_xchg_ref_pkg.sv
tsk_formal_xchg_history.sv
tsk_xchg_formal.sv
