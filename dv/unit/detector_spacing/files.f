-f rtl/common/common.f
-f rtl/detector/detector.f
dv/unit/detector_spacing/tb_detector_spacing.sv
