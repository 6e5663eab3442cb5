-f rtl/common/common.f
-f rtl/timing/timing.f
dv/unit/timing_ted/tb_timing_ted.sv
