`verilator_config
// The upset tests flip stored bits of the RAM macro models and of the three-copy registers
public_flat_rw -module "tsk_tmr_reg" -var "copy_q"
public_flat_rw -module "fakeram7_256x34" -var "mem"
public_flat_rw -module "fakeram7_2048x39" -var "mem"
public_flat_rw -module "fakeregfile_64x64" -var "mem"
