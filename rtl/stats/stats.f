rtl/stats/wgx_stats_pkg.sv
rtl/stats/wgx_stats_cnt.sv
rtl/stats/wgx_stats_gate.sv
rtl/stats/wgx_stats_event.sv
rtl/stats/wgx_stats.sv
