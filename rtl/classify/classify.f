rtl/classify/tsk_classify_carry_save.sv
rtl/classify/tsk_classify.sv
