-f rtl/common/common.f
-f rtl/detector/detector.f
dv/unit/detector_stream/tb_detector_stream.sv
