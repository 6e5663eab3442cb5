-f rtl/common/common.f
-f rtl/stream/stream.f
dv/common/tb_dma_stub.sv
dv/unit/tb_unit_pkg.sv
dv/unit/tb_unit_clock.sv
dv/unit/stream_gates/tb_stream_gates.sv
