rtl/jetfind/tsk_jetfind_pkg.sv
rtl/jetfind/tsk_jetfind_pileup.sv
rtl/jetfind/tsk_jetfind_store.sv
rtl/jetfind/tsk_jetfind_pair_sum.sv
rtl/jetfind/tsk_jetfind_shift.sv
rtl/jetfind/tsk_jetfind_strip.sv
rtl/jetfind/tsk_jetfind_plane.sv
rtl/jetfind/tsk_jetfind_seed.sv
rtl/jetfind/tsk_jetfind_compact.sv
rtl/jetfind/tsk_jetfind.sv
