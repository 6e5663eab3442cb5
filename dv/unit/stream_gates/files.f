-f rtl/common/common.f
-f rtl/stream/stream.f
dv/common/tb_dma_stub.sv
dv/unit/stream_gates/tb_stream_gates.sv
