-f rtl/common/common.f
-f rtl/equalizer/equalizer.f
dv/unit/tb_unit_pkg.sv
dv/unit/tb_unit_clock.sv
dv/unit/equalizer_pred/tb_equalizer_pred.sv
