+incdir+rtl/common
-f rtl/common/common.f
-f rtl/macros_sim.f
-f rtl/tcorr/tcorr.f
dv/unit/tcorr/tb_tcorr.sv
