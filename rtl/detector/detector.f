rtl/detector/wgx_det_levels.sv
rtl/detector/wgx_det_acs.sv
rtl/detector/wgx_det_trace.sv
rtl/detector/wgx_det_engine.sv
rtl/detector/wgx_det_sched.sv
rtl/detector/wgx_detector.sv
