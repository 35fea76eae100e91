rtl/weight/tsk_weight_lut.sv
rtl/weight/tsk_weight_slice.sv
rtl/weight/tsk_weight.sv
