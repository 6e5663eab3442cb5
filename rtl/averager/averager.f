rtl/averager/wgx_avg_gain_pkg.sv
rtl/averager/wgx_avg_pkg.sv
rtl/averager/wgx_avg_pass.sv
rtl/averager/wgx_avg_xbar.sv
rtl/averager/wgx_avg_banks.sv
rtl/averager/wgx_avg_pattern.sv
rtl/averager/wgx_avg_corr.sv
rtl/averager/wgx_avg_wadd.sv
rtl/averager/wgx_avg_mul.sv
rtl/averager/wgx_avg_pw50.sv
rtl/averager/wgx_avg_calc.sv
rtl/averager/wgx_avg_out.sv
rtl/averager/wgx_averager.sv
