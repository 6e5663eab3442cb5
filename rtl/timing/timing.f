rtl/timing/wgx_timing_coef_pkg.sv
rtl/timing/wgx_timing_farrow.sv
rtl/timing/wgx_timing_horner.sv
rtl/timing/wgx_timing_nco.sv
rtl/timing/wgx_timing_angle.sv
rtl/timing/wgx_timing_zps_sums.sv
rtl/timing/wgx_timing_zps_mac.sv
rtl/timing/wgx_timing_zps_solve.sv
rtl/timing/wgx_timing_zps.sv
rtl/timing/wgx_timing_ted.sv
rtl/timing/wgx_timing.sv
