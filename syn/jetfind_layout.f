-f rtl/jetfind/jetfind.f
syn/tsk_jetfind_layout.sv
