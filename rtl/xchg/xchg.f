rtl/xchg/tsk_xchg_pkg.sv
rtl/xchg/tsk_xchg.sv
