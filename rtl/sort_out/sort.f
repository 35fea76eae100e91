rtl/sort_out/tsk_sort_pkg.sv
rtl/sort_out/tsk_sort_beat.sv
rtl/sort_out/tsk_sort_merge.sv
rtl/sort_out/tsk_sort.sv
