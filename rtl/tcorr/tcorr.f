rtl/tcorr/tsk_tcorr_lut.sv
rtl/tcorr/tsk_tcorr_slice.sv
rtl/tcorr/tsk_tcorr.sv
