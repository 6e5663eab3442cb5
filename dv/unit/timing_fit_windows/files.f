-f rtl/common/common.f
-f rtl/timing/timing.f
dv/unit/timing_fit_phase/tb_timing_fit.sv
