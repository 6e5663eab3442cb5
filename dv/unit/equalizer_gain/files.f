-f rtl/common/common.f
-f rtl/equalizer/equalizer.f
dv/macros/fakeram7_256x256.sv
+incdir+dv/unit/equalizer_fir
dv/unit/equalizer_gain/tb_equalizer_gain.sv
