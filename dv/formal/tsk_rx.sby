[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top tsk_rx_formal -I . \
  tsk_pkg.sv tsk_rx_pkg.sv tsk_ram_1r1w.sv fakeregfile_64x64.sv \
  tsk_rx_lane.sv tsk_rx_vtx.sv tsk_rx.sv tsk_formal_counter.sv tsk_rx_formal.sv
prep -top tsk_rx_formal
opt_mem
memory_map
opt -fast
opt_clean

[files]
../../rtl/common/tsk_assert.svh
../../rtl/common/tsk_pkg.sv
../../rtl/common/tsk_ram_1r1w.sv
../../rtl/common/sim/fakeregfile_64x64.sv
../../rtl/rx/tsk_rx_pkg.sv
../../rtl/rx/tsk_rx_lane.sv
../../rtl/rx/tsk_rx_vtx.sv
../../rtl/rx/tsk_rx.sv
tsk_formal_counter.sv
tsk_rx_formal.sv
