-f rtl/common/common.f
dv/macros/fakeregfile_128x64.sv
-f rtl/histo/histo.f
dv/common/tb_dma_stub.sv
dv/unit/tb_unit_pkg.sv
dv/unit/tb_unit_clock.sv
dv/unit/histo_bins/tb_histo_bins.sv
