rtl/sort_out/tsk_out.sv
