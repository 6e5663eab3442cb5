rtl/capture/wgx_capture_pkg.sv
rtl/capture/wgx_capture_probe.sv
rtl/capture/wgx_capture_trigger.sv
rtl/capture/wgx_capture_ring.sv
rtl/capture/wgx_capture.sv
