-f rtl/common/common.f
dv/macros/fakeram7_256x256.sv
-f rtl/capture/capture.f
dv/common/tb_dma_stub.sv
dv/unit/tb_unit_pkg.sv
dv/unit/capture_scope/tb_capture_scope.sv
