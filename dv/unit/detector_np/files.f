-f rtl/common/common.f
-f rtl/detector/detector.f
dv/unit/detector_np/tb_detector_np.sv
