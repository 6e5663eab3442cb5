rtl/timing/wgx_timing_coef_pkg.sv
rtl/timing/wgx_timing_fit_pkg.sv
rtl/timing/wgx_timing_farrow.sv
rtl/timing/wgx_timing_horner.sv
rtl/timing/wgx_timing_nco.sv
rtl/timing/wgx_timing_fit_mac.sv
rtl/timing/wgx_timing_fit_sums.sv
rtl/timing/wgx_timing_fit_angle.sv
rtl/timing/wgx_timing_fit_record.sv
rtl/timing/wgx_timing_fit_line.sv
rtl/timing/wgx_timing_fit.sv
rtl/timing/wgx_timing_ted.sv
rtl/timing/wgx_timing.sv
