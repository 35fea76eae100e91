rtl/classify/tsk_classify.sv
