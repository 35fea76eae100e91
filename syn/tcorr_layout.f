-f rtl/tcorr/tcorr.f
syn/tsk_tcorr_layout.sv
