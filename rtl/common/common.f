rtl/common/tsk_pkg.sv
rtl/common/tsk_rst_sync.sv
rtl/common/tsk_ram_sp.sv
rtl/common/tsk_ram_1r1w.sv
rtl/common/tsk_add4.sv
rtl/common/tsk_carry_save.sv
rtl/common/tsk_secded_enc.sv
rtl/common/tsk_secded_dec.sv
rtl/common/tsk_tmr_reg.sv
rtl/common/tsk_scrub.sv
rtl/common/tsk_scrub_copy.sv
