-f rtl/common/common.f
-f rtl/stats/stats.f
dv/unit/tb_unit_pkg.sv
dv/unit/tb_unit_clock.sv
dv/unit/stats_count/tb_stats_count.sv
