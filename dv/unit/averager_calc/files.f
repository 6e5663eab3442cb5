-f rtl/common/common.f
-f rtl/averager/averager.f
dv/macros/fakeregfile_128x64.sv
dv/common/tb_dma_stub.sv
dv/unit/averager_banks/tb_averager.sv
