[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top tsk_out_formal -I . \
  tsk_pkg.sv fakeregfile_64x64.sv tsk_ram_1r1w.sv tsk_tmr_reg.sv tsk_out.sv \
  tsk_formal_counter.sv tsk_out_formal.sv
prep -top tsk_out_formal

[files]
../../rtl/common/tsk_assert.svh
../../rtl/common/tsk_pkg.sv
../../rtl/common/tsk_ram_1r1w.sv
../../rtl/common/tsk_tmr_reg.sv
../../rtl/common/sim/fakeregfile_64x64.sv
../../rtl/sort_out/tsk_out.sv
tsk_formal_counter.sv
tsk_out_formal.sv
