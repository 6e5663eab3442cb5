-f rtl/common/common.f
-f rtl/frontend/frontend.f
-f rtl/timing/timing.f
-f rtl/repack/repack.f
rtl/capture/wgx_capture_pkg.sv
dv/unit/capture_latency/tb_capture_latency.sv
