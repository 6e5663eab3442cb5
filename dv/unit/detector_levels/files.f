-f rtl/common/common.f
-f rtl/detector/detector.f
dv/unit/detector_levels/tb_detector_levels.sv
