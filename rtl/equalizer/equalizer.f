rtl/equalizer/wgx_eq_fir.sv
rtl/equalizer/wgx_eq_align.sv
rtl/equalizer/wgx_eq_error.sv
rtl/equalizer/wgx_eq_lms.sv
rtl/equalizer/wgx_eq_pred.sv
rtl/equalizer/wgx_equalizer.sv
