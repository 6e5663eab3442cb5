-f rtl/common/common.f
-f rtl/timing/timing.f
dv/unit/timing_loop/tb_timing_loop.sv
